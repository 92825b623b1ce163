// Median windows and the outlier decision of the delay engine.
// Each port has an offset window and a round-trip window. A sample is judged
// against the median of the window of its own kind and port, and every
// sample, outlier or not, enters that window when the record commits.
`include "sq_widths.vh"

module sq_delay_outlier #(
    parameter integer NUM_PORTS = 1
) (
    input wire clk,
    input wire rst,

    input wire [`SQ_DELAY_STATE_W-1:0] state,

    input wire                   rec_kind,
    input wire                   port,
    input wire                   rec_current,
    input wire [           63:0] sample,
    input wire [  NUM_PORTS-1:0] clear_port,
    input wire [`SQ_EPOCH_W-1:0] tod_epoch,
    input wire [           31:0] cfg_rt_outlier_thr,
    input wire [           31:0] cfg_off_outlier_thr,

    output wire window_ready,
    output wire median_done,
    output wire outlier
);

  `include "sq_delay_states.vh"

  localparam [2:0] MIN_SAMPLES = 3'd3;

  reg  [`SQ_EPOCH_W-1:0] last_epoch_reg;
  reg  [           64:0] deviation_reg;
  reg                    outlier_reg;

  // windows, offset windows first
  wire [NUM_PORTS*2-1:0] win_clear;
  wire [NUM_PORTS*2-1:0] win_insert;
  wire [          319:0] win_samples    [0:NUM_PORTS*2-1];
  wire [            2:0] win_count      [0:NUM_PORTS*2-1];
  wire                   epoch_changed;

  wire                   med_start;
  wire [          319:0] med_samples;
  wire [            2:0] med_count;
  wire [           63:0] med_value;

  wire [           31:0] threshold;
  wire                   below;
  wire [           63:0] magnitude;
  wire                   magnitude_high;
  wire                   beyond;

  function integer window_slot;
    input kind;
    input port_number;
    begin
      window_slot = kind ? (NUM_PORTS + {31'd0, port_number}) : {31'd0, port_number};
    end
  endfunction

  // A time-of-day step empties every offset window, so we watch the epoch.
  assign epoch_changed = (tod_epoch != last_epoch_reg);

  genvar w;
  generate
    for (w = 0; w < NUM_PORTS * 2; w = w + 1) begin : g_window
      assign win_clear[w] = clear_port[w%NUM_PORTS] || ((w < NUM_PORTS) && epoch_changed);
      assign win_insert[w] = (state == ST_COMMIT) && rec_current && (window_slot(
          rec_kind, port
      ) == w);
      sq_delay_window window (
          .clk    (clk),
          .rst    (rst),
          .clear  (win_clear[w]),
          .insert (win_insert[w]),
          .value  (sample),
          .samples(win_samples[w]),
          .count  (win_count[w])
      );
    end
  endgenerate

  // median of the window in use
  assign med_samples = win_samples[window_slot(rec_kind, port)];
  assign med_count   = win_count[window_slot(rec_kind, port)];
  assign med_start   = (state == ST_MED_START) && window_ready;

  sq_delay_median median_finder (
      .clk    (clk),
      .rst    (rst),
      .start  (med_start),
      .samples(med_samples),
      .count  (med_count),
      .done   (median_done),
      .median (med_value)
  );

  // Deviation from the median against the threshold in one compare. Below
  // the median we use ~deviation, which is |deviation| - 1, so the strict
  // bound becomes magnitude >= threshold there.
  assign threshold = rec_kind ? cfg_rt_outlier_thr : cfg_off_outlier_thr;
  assign below = deviation_reg[64];
  assign magnitude = deviation_reg[63:0] ^ {64{below}};
  assign magnitude_high = magnitude[63:32] != 32'd0;
  assign beyond = magnitude_high || (magnitude[31:0] > threshold) ||
      (below && (magnitude[31:0] == threshold));

  always @(posedge clk) begin
    if (rst) begin
      last_epoch_reg <= 4'd0;
      deviation_reg  <= 65'd0;
      outlier_reg    <= 1'b0;
    end else begin
      last_epoch_reg <= tod_epoch;

      case (state)
        ST_MED_START: begin
          outlier_reg <= 1'b0;
        end

        ST_DEVIATION: begin
          deviation_reg <= {sample[63], sample} - {med_value[63], med_value};
        end

        ST_OUTLIER: begin
          outlier_reg <= beyond;
        end

        default: begin
        end
      endcase
    end
  end

  assign window_ready = (med_count >= MIN_SAMPLES);
  assign outlier = outlier_reg;

endmodule

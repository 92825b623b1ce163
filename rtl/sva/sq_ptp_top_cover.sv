// Cover points that need the whole block: a master switch with a new UTC
// offset and a bit-slide change carried into the next delay exchange
module sq_ptp_top_cover #(
    parameter integer NUM_PORTS = 1
) (
    input wire                 clk_ref,
    input wire                 rst_ref,
    input wire                 evt_utc_offset_change,
    input wire [NUM_PORTS-1:0] evt_master_change,
    input wire [NUM_PORTS-1:0] evt_slide_change,
    input wire [NUM_PORTS-1:0] evt_link_down,
    input wire [NUM_PORTS-1:0] port_xr_valid,
    input wire [NUM_PORTS-1:0] port_xr_kind
);

  // A slide change is pending on its port until the port's next delay pair
  // record, or until the link drops again.
  logic [NUM_PORTS-1:0] slide_pending;
  logic [NUM_PORTS-1:0] slide_exchange;
  logic                 master_changed;

  always_comb begin
    slide_exchange = slide_pending & port_xr_valid & port_xr_kind;
  end

  always_ff @(posedge clk_ref) begin
    if (rst_ref) begin
      slide_pending  <= '0;
      master_changed <= 1'b0;
    end else begin
      slide_pending  <= (slide_pending & ~evt_link_down & ~slide_exchange) | evt_slide_change;
      master_changed <= master_changed | (evt_master_change != '0);
    end
  end

  covergroup cg_top_corner @(posedge clk_ref iff (!rst_ref));
    master_switch_utc_offset: coverpoint evt_utc_offset_change && (master_changed || evt_master_change != '0) {
      bins switched = {1'b1};
    }
    slide_change_next_exchange: coverpoint slide_exchange != '0 {bins carried = {1'b1};}
  endgroup

  cg_top_corner top_corner = new();

endmodule

bind sq_ptp_top sq_ptp_top_cover #(
    .NUM_PORTS(NUM_PORTS)
) cover_inst (
    .clk_ref              (clk_ref),
    .rst_ref              (rst_ref),
    .evt_utc_offset_change(evt_utc_offset_change),
    .evt_master_change    (evt_master_change),
    .evt_slide_change     (evt_slide_change),
    .evt_link_down        (evt_link_down),
    .port_xr_valid        (port_xr_valid),
    .port_xr_kind         (port_xr_kind)
);

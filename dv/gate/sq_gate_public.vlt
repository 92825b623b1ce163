// VPI access for the testbench only, the netlist stays private
`verilator_config

// The generate blocks are left out, or their genvar would turn g_port into a
// plain scope that cocotb cannot index. The models below the top mark their
// own signals public.
public_flat_rw -module "sq_tb_top" -var "NUM_PORTS"
public_flat_rw -module "sq_tb_top" -var "clk*"
public_flat_rw -module "sq_tb_top" -var "rst_*"
public_flat_rw -module "sq_tb_top" -var "ext_event_in"
public_flat_rw -module "sq_tb_top" -var "s_apb_*"
public_flat_rw -module "sq_tb_top" -var "irq"
public_flat_rw -module "sq_tb_top" -var "s_axis_*"
public_flat_rw -module "sq_tb_top" -var "m_axis_*"
public_flat_rw -module "sq_tb_top" -var "pps_out"

rtl/wrap/pl_lbist_sync2.sv
rtl/wrap/pl_lbist_rst_sync.sv
rtl/wrap/pl_lbist_clk_gate.sv
psn/rtl/psn_test_clock_cell.sv
psn/dv/unit/clock_cell/tb_clock_cell.sv

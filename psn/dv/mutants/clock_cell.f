psn/rtl/pkg/psn_pkg.sv
psn/rtl/psn_test_clock_cell.sv

psn/rtl/pkg/psn_pkg.sv
psn/rtl/psn_fifo.sv
psn/rtl/psn_host_admit.sv
psn/rtl/psn_host_return.sv
psn/rtl/psn_host_regs.sv
psn/rtl/psn_host_top.sv

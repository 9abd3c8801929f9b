+incdir+psn/dv/unit/host
rtl/wrap/pl_lbist_rst_sync.sv
rtl/wrap/pl_lbist_ram.sv
psn/rtl/pkg/psn_pkg.sv
psn/rtl/pkg/psn_repair_map_pkg.sv
psn/rtl/psn_fifo.sv
psn/rtl/psn_repair_crc.sv
psn/rtl/psn_repair_check.sv
psn/rtl/psn_repair_seq.sv
psn/rtl/psn_repair_expand.sv
psn/rtl/psn_repair_collect.sv
psn/rtl/psn_repair_ctrl.sv
psn/rtl/psn_host_admit.sv
psn/rtl/psn_host_return.sv
psn/rtl/psn_host_regs.sv
psn/rtl/psn_host_top.sv
psn/dv/unit/host/tb_host_bench.sv
psn/dv/unit/host/tb_host_repair_bench.sv
psn/dv/unit/host/tb_host.sv

--timescale 1ps/1ps
+incdir+psn/dv/rtb
-f psn/rtl/psn.f
psn/dv/rtb/psn_rtb_if.sv
psn/dv/rtb/psn_rtb_pkg.sv
psn/dv/rtb/psn_rtb_repair_chain.sv
psn/dv/rtb/psn_rtb_variant_ring.sv
psn/dv/rtb/psn_rtb_top.sv

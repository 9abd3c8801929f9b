// Cycle-by-cycle comparison of the ring's outputs against the model

class psn_tb_scoreboard;
  int unsigned width;
  longint compared = 0;
  longint mismatches = 0;

  function new(int unsigned width);
    this.width = width;
  endfunction

  function void expect_bits(longint unsigned seen, longint unsigned expected, string signal);
    if (seen != expected) begin
      mismatches++;
      psn_tb_report::error($sformatf("%s: expected 0x%0h, seen 0x%0h", signal, expected, seen));
    end
  endfunction

  function void compare(const ref psn_ring_in_t in, const ref psn_ring_out_t seen,
                        const ref psn_ring_out_t pred, bit host_in_reset);
    compared++;
    psn_tb_report::checks++;
    expect_bits(seen.tp.vld, pred.tp.vld, "o_tp_vld");
    if (pred.tp.vld) begin
      expect_bits(seen.tp.sof, pred.tp.sof, "o_tp_sof");
      expect_bits(seen.tp.data, pred.tp.data, "o_tp_data");
    end
    expect_bits(seen.ring.vld, pred.ring.vld, "o_ring_vld");
    if (pred.ring.vld) begin
      expect_bits(seen.ring.sof, pred.ring.sof, "o_ring_sof");
      expect_bits(seen.ring.data, pred.ring.data, "o_ring_data");
    end
    expect_bits(seen.st_tready, pred.st_tready, "o_st_tready");
    expect_bits(seen.sr_tvalid, pred.sr_tvalid, "o_sr_tvalid");
    if (pred.sr_tvalid) begin
      expect_bits(seen.sr_tdata, pred.sr_tdata, "o_sr_tdata");
      expect_bits(seen.sr_tuser, pred.sr_tuser, "o_sr_tuser");
    end
    if (host_in_reset) expect_bits(seen.pready, 1'b0, "o_pready in reset");
    else if (in.psel && in.penable) begin
      expect_bits(seen.pready, pred.pready, $sformatf("o_pready at 0x%03h", in.paddr));
      if (!in.pwrite) expect_bits(seen.prdata, pred.prdata, $sformatf("o_prdata at 0x%03h", in.paddr));
      expect_bits(seen.pslverr, pred.pslverr, $sformatf("o_pslverr at 0x%03h", in.paddr));
    end
    expect_bits(seen.fuse_req, pred.fuse_req, "o_fuse_req");
    expect_bits(seen.repair_fail, pred.repair_fail, "o_repair_fail");
    expect_bits(seen.irq, pred.irq, "o_irq");
    for (int j = 0; j < PSN_SCAN_NODES; j++) begin
      expect_bits(seen.si[j], pred.si[j], $sformatf("o_si[%0d]", j));
      expect_bits(seen.se[j], pred.se[j], $sformatf("o_se[%0d]", j));
      expect_bits(seen.clk_en[j], pred.clk_en[j], $sformatf("o_clk_en[%0d]", j));
      expect_bits(seen.clk_sel_func[j], pred.clk_sel_func[j], $sformatf("o_clk_sel_func[%0d]", j));
      expect_bits(seen.cap_req[j], pred.cap_req[j], $sformatf("o_cap_req[%0d]", j));
      expect_bits(seen.test_mode[j], pred.test_mode[j], $sformatf("o_test_mode[%0d]", j));
    end
    for (int r = 0; r < PSN_REPAIR_NODES; r++) begin
      expect_bits(seen.rep_shift[r], pred.rep_shift[r], $sformatf("o_rep_shift[%0d]", r));
      if (pred.rep_shift[r]) expect_bits(seen.rep_si[r], pred.rep_si[r], $sformatf("o_rep_si[%0d]", r));
      expect_bits(seen.rep_update[r], pred.rep_update[r], $sformatf("o_rep_update[%0d]", r));
      expect_bits(seen.rep_capture[r], pred.rep_capture[r], $sformatf("o_rep_capture[%0d]", r));
      expect_bits(seen.rep_test_mode[r], pred.rep_test_mode[r], $sformatf("o_rep_test_mode[%0d]", r));
    end
  endfunction
endclass

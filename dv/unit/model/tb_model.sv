// Reference model checked against hand-worked cases of the interface specification
module tb_model;
  import pl_lbist_pkg::*;
  import pl_lbist_regmap_pkg::*;
  import pl_lbist_tables_pkg::*;
  import pl_tb_model_pkg::*;

  int errors = 0;

  // Channel input that is easy to follow by hand
  class cycle_source extends pl_tb_chan_source;
    virtual function bit [7:0] value(longint cycle);
      return cycle[7:0] ^ 8'h5a;
    endfunction
  endclass

  function automatic void expect_eq(string what, longint seen, longint expected);
    if (seen !== expected) begin
      $display("MISMATCH %s: seen %0d (0x%0h), expected %0d (0x%0h)", what, seen, seen, expected,
               expected);
      errors++;
    end
  endfunction

  function automatic void expect_vec(string what, bit [255:0] seen, bit [255:0] expected);
    if (seen !== expected) begin
      $display("MISMATCH %s: seen 0x%0h, expected 0x%0h", what, seen, expected);
      errors++;
    end
  endfunction

  function automatic bit [31:0] mode_word(launch_mode_e mode, int divider, bit stagger,
                                          int se_settle, int hu_settle, bit compare = 0);
    bit [31:0] word = '0;
    word[MODE_LSB+:2] = mode;
    word[DIVIDER_LSB+:4] = 4'(divider);
    word[STAGGER_BIT] = stagger;
    word[COMPARE_BIT] = compare;
    word[SE_SETTLE_LSB+:3] = 3'(se_settle);
    word[HU_SETTLE_LSB+:3] = 3'(hu_settle);
    return word;
  endfunction

  function automatic bit [31:0] domain_word(bit [3:0] enable, int p0, int p1, int p2, int p3);
    bit [31:0] word = '0;
    word[DOMAIN_EN_LSB+:4] = enable;
    word[SPACING_LSB+:2]   = 2'(p0 - 1);
    word[SPACING_LSB+2+:2] = 2'(p1 - 1);
    word[SPACING_LSB+4+:2] = 2'(p2 - 1);
    word[SPACING_LSB+6+:2] = 2'(p3 - 1);
    return word;
  endfunction

  // Small run with the demonstrator chains left unknown and masked
  function automatic pl_tb_model small_run(bit [31:0] mode, bit [31:0] domains, int length,
                                           int patterns, int interval);
    pl_tb_model m = new();
    m.cfg_mode = mode;
    m.cfg_domain = domains;
    m.cfg_chain = length;
    m.cfg_patterns = patterns;
    m.cfg_interval = interval;
    m.static_mask = 256'hffff;
    m.start_cycle = 100;
    m.demo_mode = DEMO_UNKNOWN;
    m.allow_unmasked_x = 1;
    return m;
  endfunction

  // Expected per-cycle values from sets of run cycles
  function automatic void expect_timeline(string name, pl_tb_model m, int last, bit [3:0] gate[int],
                                          bit [3:0] se_low[int], bit [3:0] hu_low[int]);
    for (int r = 0; r <= last; r++) begin
      longint cycle = m.abs_cycle(r);
      bit [3:0] gate_expected = gate.exists(r) ? gate[r] : 4'h0;
      bit [3:0] se_expected = se_low.exists(r) ? ~se_low[r] : 4'hf;
      bit [3:0] hu_expected = hu_low.exists(r) ? ~hu_low[r] : 4'hf;
      expect_eq($sformatf("%s gate_en run cycle %0d", name, r), m.gate_en(cycle), gate_expected);
      expect_eq($sformatf("%s se_cell run cycle %0d", name, r), m.se_cell(cycle), se_expected);
      expect_eq($sformatf("%s hu_cell run cycle %0d", name, r), m.hu_cell(cycle), hu_expected);
      expect_eq($sformatf("%s scan_en run cycle %0d", name, r), m.scan_en(cycle - 2), se_expected);
      expect_eq($sformatf("%s hold_update run cycle %0d", name, r), m.hold_update(cycle - 2),
                hu_expected);
    end
  endfunction

  function automatic bit [255:0] func_step(bit [255:0] value, int length);
    bit [255:0] next = (value << 1) ^ value ^ 256'(1);
    return next & ({256{1'b1}} >> (256 - length));
  endfunction

  //--------------------------------------------------------------------------------------------

  task automatic test_generator();
    bit [255:0] slice;
    expect_eq("ring step of bit 0", pl_tb_ring_step(64'h1), 64'h2);
    expect_eq("ring step of bit 13", pl_tb_ring_step(64'h1 << 13), 64'h4080);
    expect_eq("ring step of bit 63", pl_tb_ring_step(64'h1 << 63), 64'h1);
    expect_eq("ring step of bit 55", pl_tb_ring_step(64'h1 << 55), (64'h1 << 56) | (64'h1 << 48));
    expect_eq("ring step of bit 48", pl_tb_ring_step(64'h1 << 48), (64'h1 << 49) | (64'h1 << 41));
    expect_eq("ring step of bit 22", pl_tb_ring_step(64'h1 << 22), (64'h1 << 23) | (64'h1 << 15));
    expect_eq("ring step of bit 38", pl_tb_ring_step(64'h1 << 38), (64'h1 << 39) | (64'h1 << 33));
    expect_eq("injector of channel 0", pl_tb_inject(8'h01), 64'h10);
    expect_eq("injector of channel 7", pl_tb_inject(8'h80), 64'h1 << 60);

    // Chain 0 taps 37, 12 and 11
    slice = pl_tb_slice(64'h1 << 37);
    expect_eq("chain 0 from bit 37", slice[0], 1);
    slice = pl_tb_slice((64'h1 << 37) | (64'h1 << 12));
    expect_eq("chain 0 from bits 37 and 12", slice[0], 0);
    slice = pl_tb_slice(64'h2);
    expect_eq("chain 2 from bit 1", slice[2], 1);
  endtask

  task automatic test_misr();
    expect_eq("MISR shift of bit 63", pl_tb_misr_shift(64'h1 << 63), 64'hb000_0000_0000_0001);
    expect_eq("MISR shift of bit 0", pl_tb_misr_shift(64'h1), 64'h2);
    expect_eq("MISR takes output 15 on bit 60", pl_tb_misr_step('0, 16'h8000), 64'h1 << 60);
    expect_eq("MISR takes output 1 on bit 4", pl_tb_misr_step('0, 16'h0002), 64'h10);
    expect_eq("compactor of chain 0", pl_tb_compact(256'h1, '0), 16'h0910);
    expect_eq("compactor of chain 0 masked", pl_tb_compact(256'h1, 256'h1), 16'h0);
    expect_eq("compactor of chains 0 and 1", pl_tb_compact(256'h3, '0), 16'h0910 ^ 16'h0015);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      expect_eq($sformatf("compactor column %0d weight", c), $countones(COMPACT_COLS[c]), 3);
    end
  endtask

  task automatic test_placement();
    int unsigned offset [NUM_DOMAINS];
    int unsigned window;

    pl_tb_model_cfg::place(4'hf, '{2, 1, 1, 1}, 1, offset, window);
    expect_eq("spacings 2,1,1,1 x_0", offset[0], 0);
    expect_eq("spacings 2,1,1,1 x_1", offset[1], 4);
    expect_eq("spacings 2,1,1,1 x_2", offset[2], 6);
    expect_eq("spacings 2,1,1,1 x_3", offset[3], 8);
    expect_eq("spacings 2,1,1,1 W", window, 10);

    pl_tb_model_cfg::place(4'hf, '{1, 1, 1, 1}, 1, offset, window);
    expect_eq("spacings 1,1,1,1 x_3", offset[3], 6);
    expect_eq("spacings 1,1,1,1 W", window, 8);

    pl_tb_model_cfg::place(4'hf, '{2, 1, 1, 1}, 0, offset, window);
    expect_eq("stagger off x_1", offset[1], 0);
    expect_eq("stagger off W", window, 3);

    // Lower spacing placed after the higher one, disabled domain takes no slot
    pl_tb_model_cfg::place(4'b1010, '{4, 1, 4, 3}, 1, offset, window);
    expect_eq("domains 1 and 3 x_3", offset[3], 0);
    expect_eq("domains 1 and 3 x_1", offset[1], 6);
    expect_eq("domains 1 and 3 W", window, 8);
  endtask

  task automatic test_checks();
    pl_tb_run_t run;
    pl_tb_pat_t pat;
    bit [31:0] loc_d1;

    run = pl_tb_model_cfg::decode_run(32'h0, 32'd256, 32'd4, 32'd2, 32'h1, 32'h0);

    // Overhead examples
    loc_d1 = mode_word(MODE_LOC, 1, 1, 2, 0);
    pat = pl_tb_model_cfg::decode_pat(loc_d1, domain_word(4'hf, 1, 1, 1, 1), '0, 1);
    expect_eq("LOC D=1 four domains W", pat.window, 8);
    expect_eq("LOC D=1 SE=2 overhead", pl_tb_model_cfg::overhead(pat), 12);
    expect_eq("LOC D=1 SE=2 accepted", pl_tb_model_cfg::check(run, pat, 1, 1, 1, 0), ERR_NONE);
    pat = pl_tb_model_cfg::decode_pat(mode_word(MODE_LOC, 1, 1, 3, 0),
                                      domain_word(4'hf, 1, 1, 1, 1), '0, 1);
    expect_eq("LOC D=1 SE=3 overhead", pl_tb_model_cfg::overhead(pat), 14);
    expect_eq("LOC D=1 SE=3 refused", pl_tb_model_cfg::check(run, pat, 1, 1, 1, 0), ERR_OVERHEAD);

    // ES at D = 1, four staggered domains of spacing 1: 1 + 0 + 8 + 0
    pat = pl_tb_model_cfg::decode_pat(mode_word(MODE_ES, 1, 1, 0, 0), domain_word(4'hf, 1, 1, 1, 1),
                                      '0, 1);
    expect_eq("ES D=1 overhead", pl_tb_model_cfg::overhead(pat), 9);

    // Spacings 3, 3, 3, 4 staggered: x = 8, 14, 20, 0 and W = 24, refused
    pat = pl_tb_model_cfg::decode_pat(mode_word(MODE_LOC, 2, 1, 0, 0),
                                      domain_word(4'hf, 3, 3, 3, 4), '0, 1);
    expect_eq("spacings 3,3,3,4 W", pat.window, 24);
    expect_eq("spacings 3,3,3,4 refused", pl_tb_model_cfg::check(run, pat, 1, 1, 1, 0),
              ERR_OVERHEAD);

    // Check table, one case per code
    check_case("mode 3", 32'h3 | mode_word(MODE_LOC, 0, 0, 0, 0), 4'hf, 256, 4, 2, 1, 1, 1,
               ERR_MODE_INVALID);
    check_case("ES without latch", mode_word(MODE_ES, 2, 0, 0, 0), 4'hf, 256, 4, 2, 0, 1, 1,
               ERR_NO_HOLD_LATCH);
    check_case("top-up without channels", mode_word(MODE_LOC, 2, 0, 0, 0) | (1 << TOPUP_BIT), 4'hf,
               256, 4, 2, 1, 0, 1, ERR_NO_DECOMP);
    check_case("masks without mask unit", mode_word(MODE_LOC, 2, 0, 0, 0) | (1 << PPM_BIT), 4'hf,
               256, 4, 2, 1, 1, 0, ERR_NO_MASK);
    check_case("ES with top-up, masks and scan-out", mode_word(MODE_ES, 2, 0, 0, 0
               ) | (1 << TOPUP_BIT) | (1 << PPM_BIT) | (1 << SCANOUT_BIT), 4'hf, 256, 4, 2, 1, 1, 1,
               ERR_NONE);
    check_case("LOS staggered", mode_word(MODE_LOS, 2, 1, 0, 0), 4'h3, 256, 4, 2, 1, 1, 1,
               ERR_NONE);
    check_case("divider 0", mode_word(MODE_LOC, 0, 0, 0, 0), 4'hf, 256, 4, 2, 1, 1, 1, ERR_DIVIDER);
    check_case("divider 9", mode_word(MODE_LOC, 9, 0, 0, 0), 4'hf, 256, 4, 2, 1, 1, 1, ERR_DIVIDER);
    check_case("divider 1 with scan-out", mode_word(MODE_LOC, 1, 0, 0, 0) | (1 << SCANOUT_BIT),
               4'hf, 256, 4, 2, 1, 1, 1, ERR_CHAN_DIVIDER);
    check_case("length 0", mode_word(MODE_LOC, 2, 0, 0, 0), 4'hf, 0, 4, 2, 1, 1, 1, ERR_CHAIN_LEN);
    check_case("length 257", mode_word(MODE_LOC, 2, 0, 0, 0), 4'hf, 257, 4, 2, 1, 1, 1,
               ERR_CHAIN_LEN);
    check_case("length 1 in LOS", mode_word(MODE_LOS, 2, 0, 0, 0), 4'hf, 1, 4, 2, 1, 1, 1,
               ERR_CHAIN_LEN);
    check_case("length 4 in LOC", mode_word(MODE_LOC, 2, 0, 0, 0), 4'hf, 4, 4, 2, 1, 1, 1,
               ERR_CHAIN_LEN);
    check_case("length 5 in LOC", mode_word(MODE_LOC, 2, 0, 0, 0), 4'hf, 5, 4, 2, 1, 1, 1,
               ERR_NONE);
    check_case("masks at length 39", mode_word(MODE_LOC, 2, 0, 0, 0) | (1 << PPM_BIT), 4'hf, 39, 4,
               2, 1, 1, 1, ERR_LEN_CHANNEL);
    check_case("top-up at length 7", mode_word(MODE_LOC, 2, 0, 0, 0) | (1 << TOPUP_BIT), 4'hf, 7, 4,
               2, 1, 1, 1, ERR_LEN_CHANNEL);
    check_case("top-up at length 8", mode_word(MODE_LOC, 2, 0, 0, 0) | (1 << TOPUP_BIT), 4'hf, 8, 4,
               2, 1, 1, 1, ERR_NONE);
    check_case("no patterns", mode_word(MODE_LOC, 2, 0, 0, 0), 4'hf, 256, 0, 2, 1, 1, 1,
               ERR_PATTERN_COUNT);
    check_case("no interval", mode_word(MODE_LOC, 2, 0, 0, 0), 4'hf, 256, 4, 0, 1, 1, 1,
               ERR_INTERVAL_LEN);
    check_case("33 intervals", mode_word(MODE_LOC, 2, 0, 0, 0), 4'hf, 256, 33, 1, 1, 1, 1,
               ERR_INTERVAL_COUNT);
    check_case("32 intervals", mode_word(MODE_LOC, 2, 0, 0, 0), 4'hf, 256, 32, 1, 1, 1, 1,
               ERR_NONE);
    check_case("no domain", mode_word(MODE_LOC, 2, 0, 0, 0), 4'h0, 256, 4, 2, 1, 1, 1,
               ERR_DOMAIN_EMPTY);
    check_case("LOS settle at spacing", mode_word(MODE_LOS, 2, 0, 1, 0), 4'h1, 256, 4, 2, 1, 1, 1,
               ERR_SE_SETTLE);
    check_case("LOS settle below spacing", mode_word(MODE_LOS, 2, 0, 1, 0), 4'h2, 256, 4, 2, 1, 1,
               1, ERR_NONE);
    check_case("ES settle at spacing", mode_word(MODE_ES, 2, 0, 0, 2), 4'h2, 256, 4, 2, 1, 1, 1,
               ERR_HU_SETTLE);
    check_case("first failing check wins", 32'h3, 4'h0, 0, 0, 0, 1, 1, 1, ERR_MODE_INVALID);

    // APPLY runs only the pattern-level checks
    pat = pl_tb_model_cfg::decode_pat(mode_word(MODE_LOC, 2, 0, 0, 0),
                                      domain_word(4'hf, 1, 2, 3, 4), '0, 1);
    run.patterns = 0;
    expect_eq("APPLY skips the pattern count", pl_tb_model_cfg::check(run, pat, 1, 1, 1, 1),
              ERR_NONE);
    expect_eq("START checks the pattern count", pl_tb_model_cfg::check(run, pat, 1, 1, 1, 0),
              ERR_PATTERN_COUNT);
  endtask

  // Spacings are 1, 2, 3, 4 for domains 0 to 3
  function automatic void check_case(string name, bit [31:0] mode, bit [3:0] enable, int length,
                                     int patterns, int interval, bit hold_latch, bit decomp,
                                     bit mask, err_code_e expected);
    pl_tb_run_t run = pl_tb_model_cfg::decode_run(mode, length, patterns, interval, 1, 0);
    pl_tb_pat_t pat = pl_tb_model_cfg::decode_pat(mode, domain_word(enable, 1, 2, 3, 4), '0, mask);
    expect_eq({"check ", name}, pl_tb_model_cfg::check(run, pat, hold_latch, decomp, mask, 0),
              expected);
  endfunction

  //--------------------------------------------------------------------------------------------

  // LOC at L = 5, D = 2, SE_SETTLE = 1, domain 0 with spacing 1, two patterns of one interval
  task automatic test_loc_timeline();
    pl_tb_model m = small_run(
        mode_word(MODE_LOC, 2, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), 5, 2, 1
    );
    bit [3:0] gate[int];
    bit [3:0] se_low[int];
    bit [3:0] hu_low[int];
    int shift_cycles[$] = '{8, 10, 12, 14, 16, 21, 23, 25, 27, 29, 34, 36, 38, 40, 42};
    bit [63:0] state = 64'h1;

    m.predict();
    expect_eq("LOC start", m.start_error, ERR_NONE);
    foreach (shift_cycles[i]) gate[shift_cycles[i]] = 4'hf;
    foreach (shift_cycles[i]) gate[shift_cycles[i]] = 4'hf;
    gate[18] = 4'h1;
    gate[19] = 4'h1;
    gate[31] = 4'h1;
    gate[32] = 4'h1;
    for (int r = 17; r <= 19; r++) se_low[r] = 4'h1;
    for (int r = 30; r <= 32; r++) se_low[r] = 4'h1;
    expect_timeline("LOC", m, 50, gate, se_low, hu_low);

    expect_eq("LOC strobes", m.strobes.size(), 15);
    foreach (shift_cycles[i]) begin
      expect_eq($sformatf("LOC strobe %0d cycle", i), m.strobes[i].cycle, m.abs_cycle(
                shift_cycles[i]));
      expect_eq($sformatf("LOC strobe %0d compacted", i), m.strobes[i].compact, i >= 5);
      expect_vec($sformatf("LOC strobe %0d slice", i), m.strobes[i].slice, pl_tb_slice(state));
      state = pl_tb_ring_step(state);
    end
    expect_eq("LOC strobe 1 chain 2", m.strobes[1].slice[2], 1);

    expect_eq("LOC signatures", m.sigs.size(), 2);
    expect_eq("LOC signature 0 cycle", m.sigs[0].cycle, m.abs_cycle(32));
    expect_eq("LOC signature 0 index", m.sigs[0].index, 0);
    expect_eq("LOC signature 1 cycle", m.sigs[1].cycle, m.abs_cycle(45));
    expect_eq("LOC signature 1 index", m.sigs[1].index, 1);
    expect_eq("LOC busy from", m.busy_cycle, 104);
    expect_eq("LOC end", m.end_cycle, m.abs_cycle(48));
    expect_eq("LOC run cycles", m.run_cycles, 48);
    expect_eq("LOC patterns", m.pattern_end, 2);
    expect_eq("LOC result", m.result_end, 32'h0001_0000);
    expect_eq("LOC pass", m.pass_end, 1);
    expect_eq("LOC done irq", m.irq_status_end, 4'b1001);
    expect_eq("LOC MISR zero after the last interval", m.misr_end, 0);
    expect_eq("LOC commit", m.events[1].commit, 30);
  endtask

  // LOC with the placement example: spacings 2, 1, 1, 1 staggered
  task automatic test_stagger_timeline();
    pl_tb_model m = small_run(
        mode_word(MODE_LOC, 2, 1, 0, 0), domain_word(4'hf, 2, 1, 1, 1), 3, 1, 1
    );
    bit [3:0] gate[int];
    bit [3:0] se_low[int];
    bit [3:0] hu_low[int];

    // Shifts at 8, 10, 12, window from 14, next load at 24
    m.predict();
    gate[8]  = 4'hf;
    gate[10] = 4'hf;
    gate[12] = 4'hf;
    gate[14] = 4'h1;
    gate[16] = 4'h1;
    gate[18] = 4'h2;
    gate[19] = 4'h2;
    gate[20] = 4'h4;
    gate[21] = 4'h4;
    gate[22] = 4'h8;
    gate[23] = 4'h8;
    for (int r = 13; r <= 23; r++) se_low[r] = 4'hf;
    gate[24] = 4'hf;
    gate[26] = 4'hf;
    gate[28] = 4'hf;
    expect_timeline("stagger", m, 40, gate, se_low, hu_low);
    expect_eq("stagger run cycles", m.run_cycles, 34);
  endtask

  // LOS at L = 4, D = 1, domains 0 and 1 with spacings 2 and 1, stagger off
  task automatic test_los_timeline();
    pl_tb_model m = small_run(
        mode_word(MODE_LOS, 1, 0, 0, 0), domain_word(4'h3, 2, 1, 1, 1), 4, 2, 2
    );
    bit [3:0] gate[int];
    bit [3:0] se_low[int];
    bit [3:0] hu_low[int];

    m.predict();
    expect_eq("LOS start", m.start_error, ERR_NONE);
    for (int p = 0; p < 2; p++) begin
      int s = 8 + 6 * p;
      gate[s] = 4'hf;
      gate[s+1] = 4'hf;
      gate[s+2] = 4'hf;
      gate[s+3] = 4'hf;
      gate[s+4] = 4'h2;
      gate[s+5] = 4'h1;
      se_low[s+4] = 4'h3;
      se_low[s+5] = 4'h3;
    end
    for (int r = 20; r < 24; r++) gate[r] = 4'hf;
    expect_timeline("LOS", m, 32, gate, se_low, hu_low);
    expect_eq("LOS strobe 3 cycle", m.strobes[3].cycle, m.abs_cycle(11));
    expect_eq("LOS strobes", m.strobes.size(), 12);
    expect_eq("LOS run cycles", m.run_cycles, 29);
    expect_eq("LOS boundary", m.events[0].boundary, 11);
    expect_eq("LOS signature cycle", m.sigs[0].cycle, m.abs_cycle(26));
  endtask

  // LOS with stagger: every enabled domain takes its last shift in its own slot
  task automatic test_los_stagger();
    pl_tb_model m = small_run(
        mode_word(MODE_LOS, 2, 1, 0, 0), domain_word(4'hb, 2, 1, 1, 1), 4, 1, 1
    );
    bit [3:0] gate[int];
    bit [3:0] se_low[int];
    bit [3:0] hu_low[int];

    // x = 0, 4 and 6 for domains 0, 1 and 3; W = 8; B = 14
    m.predict();
    gate[8]  = 4'hf;
    gate[10] = 4'hf;
    gate[12] = 4'hf;
    gate[14] = 4'h5;
    gate[16] = 4'h1;
    gate[18] = 4'h2;
    gate[19] = 4'h2;
    gate[20] = 4'h8;
    gate[21] = 4'h8;
    for (int r = 15; r < 22; r++) se_low[r] = 4'h1;
    for (int r = 19; r < 22; r++) se_low[r] |= 4'h2;
    se_low[21] |= 4'h8;
    for (int r = 22; r < 29; r += 2) gate[r] = 4'hf;
    expect_timeline("LOS stagger", m, 40, gate, se_low, hu_low);
    expect_eq("LOS stagger strobes", m.strobes.size(), 8);
    expect_eq("LOS stagger strobe 3", m.strobes[3].cycle, m.abs_cycle(14));
  endtask

  // ES at L = 2, D = 2, SE and HU settle 1, domain 0 with spacing 2
  task automatic test_es_timeline();
    pl_tb_model m = small_run(
        mode_word(MODE_ES, 2, 0, 1, 1), domain_word(4'h1, 2, 1, 1, 1), 2, 1, 1
    );
    bit [3:0] gate[int];
    bit [3:0] se_low[int];
    bit [3:0] hu_low[int];

    m.predict();
    expect_eq("ES start", m.start_error, ERR_NONE);
    gate[9]  = 4'hf;
    gate[11] = 4'hf;
    gate[14] = 4'hf;
    gate[16] = 4'hf;
    gate[20] = 4'h1;
    gate[22] = 4'hf;
    gate[24] = 4'hf;
    for (int r = 8; r <= 24; r++) hu_low[r] = 4'hf;
    hu_low[12] = 4'h0;
    for (int r = 19; r <= 20; r++) hu_low[r] = 4'he;
    for (int r = 17; r <= 20; r++) se_low[r] = 4'h1;
    expect_timeline("ES", m, 36, gate, se_low, hu_low);
    expect_eq("ES commit", m.events[0].commit, 17);
    expect_eq("ES signature cycle", m.sigs[0].cycle, m.abs_cycle(27));
    expect_eq("ES run cycles", m.run_cycles, 30);
    expect_eq("ES V2 not compacted", m.strobes[2].compact, 0);
    expect_eq("ES final compacted", m.strobes[4].compact, 1);
  endtask

  // ABORT before and after the commit point of the second LOC pattern
  task automatic test_abort();
    string expected;
    pl_tb_model m = small_run(
        mode_word(MODE_LOC, 2, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), 4, 2, 1
    );
    m.add_abort(m.abs_cycle(20));
    m.predict();
    expect_eq("abort before commit case", m.abort_case, 1);
    expect_eq("abort before commit run cycles", m.run_cycles, 26);
    expect_eq("abort before commit last pulse", m.gate_en(m.abs_cycle(21)), 4'hf);
    expect_eq("abort before commit no pulse", m.gate_en(m.abs_cycle(23)), 4'h0);
    expect_eq("abort before commit scan_en", m.scan_en(m.abs_cycle(23)), 4'hf);
    expect_eq("abort before commit se_cell", m.se_cell(m.abs_cycle(24)), 4'hf);
    expect_eq("abort before commit strobes", m.strobes.size(), 6);
    expect_eq("abort before commit patterns", m.pattern_end, 1);
    expect_eq("abort before commit PATTERN at the end of BUSY", m.pattern_fits(
              m.end_cycle - 1, 1, expected), 1);
    expect_eq("abort before commit signatures", m.sigs.size(), 0);
    expect_eq("abort before commit status", m.status_end, 32'h70);
    expect_eq("abort before commit irq", m.irq_status_end, 4'b0100);

    m = small_run(mode_word(MODE_LOC, 2, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), 4, 2, 1);
    m.add_abort(m.abs_cycle(24));
    m.predict();
    expect_eq("abort at commit case", m.abort_case, 2);
    expect_eq("abort at commit launch", m.gate_en(m.abs_cycle(27)), 4'h1);
    expect_eq("abort at commit capture", m.gate_en(m.abs_cycle(28)), 4'h1);
    expect_eq("abort at commit no final unload", m.gate_en(m.abs_cycle(30)), 4'h0);
    expect_eq("abort at commit run cycles", m.run_cycles, 30);
    expect_eq("abort at commit patterns", m.pattern_end, 2);
    expect_eq("abort at commit signatures", m.sigs.size(), 1);
    expect_eq("abort at commit aborted", m.aborted, 1);
  endtask

  // ES and LOS aborts around the commit point, on the small ES and LOS runs above
  task automatic test_abort_modes();
    pl_tb_model m;
    string expected;

    m = small_run(mode_word(MODE_ES, 2, 0, 1, 1), domain_word(4'h1, 2, 1, 1, 1), 2, 1, 1);
    m.add_abort(m.abs_cycle(14));
    m.predict();
    expect_eq("ES abort before commit case", m.abort_case, 1);
    expect_eq("ES abort before commit no capture", m.gate_en(m.abs_cycle(20)), 4'h0);
    expect_eq("ES abort before commit hold update", m.hold_update(m.abs_cycle(17)), 4'hf);
    expect_eq("ES abort before commit hu_cell", m.hu_cell(m.abs_cycle(19)), 4'hf);
    expect_eq("ES abort before commit run cycles", m.run_cycles, 20);
    expect_eq("ES abort before commit patterns", m.pattern_end, 0);

    m = small_run(mode_word(MODE_ES, 2, 0, 1, 1), domain_word(4'h1, 2, 1, 1, 1), 2, 1, 1);
    m.add_abort(m.abs_cycle(15));
    m.predict();
    expect_eq("ES abort at commit case", m.abort_case, 2);
    expect_eq("ES abort at commit launch", m.hu_cell(m.abs_cycle(19)), 4'h1);
    expect_eq("ES abort at commit capture", m.gate_en(m.abs_cycle(20)), 4'h1);
    expect_eq("ES abort at commit hu_cell high", m.hu_cell(m.abs_cycle(21)), 4'hf);
    expect_eq("ES abort at commit se_cell high", m.se_cell(m.abs_cycle(21)), 4'hf);
    expect_eq("ES abort at commit no final unload", m.gate_en(m.abs_cycle(22)), 4'h0);
    expect_eq("ES abort at commit run cycles", m.run_cycles, 22);
    expect_eq("ES abort at commit patterns", m.pattern_end, 1);
    expect_eq("ES abort at commit PATTERN in the window", m.pattern_fits(
              m.abs_cycle(20), 0, expected), 1);
    expect_eq("ES abort at commit PATTERN after the window", m.pattern_fits(
              m.abs_cycle(21), 1, expected), 1);

    // Too late for the hold-update pipeline to reach the cells by B + W
    m = small_run(mode_word(MODE_ES, 2, 0, 1, 1), domain_word(4'h1, 2, 1, 1, 1), 2, 1, 1);
    m.add_abort(m.abs_cycle(18));
    m.predict();
    expect_eq("ES late abort case", m.abort_case, 2);
    expect_eq("ES late abort hu_cell low at B + W", m.hu_cell(m.abs_cycle(21)), 4'h0);
    expect_eq("ES late abort hu_cell high", m.hu_cell(m.abs_cycle(23)), 4'hf);
    expect_eq("ES late abort run cycles", m.run_cycles, 24);

    // LOS at D = 1: the last shift at B is the launch
    m = small_run(mode_word(MODE_LOS, 1, 0, 0, 0), domain_word(4'h3, 2, 1, 1, 1), 4, 2, 2);
    m.add_abort(m.abs_cycle(8));
    m.predict();
    expect_eq("LOS abort at commit case", m.abort_case, 2);
    expect_eq("LOS abort at commit last shift", m.gate_en(m.abs_cycle(11)), 4'hf);
    expect_eq("LOS abort at commit capture", m.gate_en(m.abs_cycle(13)), 4'h1);
    expect_eq("LOS abort at commit strobes", m.strobes.size(), 4);
    expect_eq("LOS abort at commit run cycles", m.run_cycles, 14);

    m = small_run(mode_word(MODE_LOS, 1, 0, 0, 0), domain_word(4'h3, 2, 1, 1, 1), 4, 2, 2);
    m.add_abort(m.abs_cycle(7));
    m.predict();
    expect_eq("LOS abort before commit case", m.abort_case, 1);
    expect_eq("LOS abort before commit no launch", m.gate_en(m.abs_cycle(11)), 4'h0);
    expect_eq("LOS abort before commit strobes", m.strobes.size(), 2);
    expect_eq("LOS abort before commit run cycles", m.run_cycles, 12);
  endtask

  // APPLY changing the divider at the first boundary, then a second APPLY while pending
  task automatic test_apply();
    pl_tb_model m = small_run(
        mode_word(MODE_LOC, 2, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), 4, 3, 1
    );
    int shift_cycles[$] = '{19, 22, 25, 28};
    m.add_apply(m.abs_cycle(5), mode_word(MODE_LOC, 3, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), '0);
    m.add_apply(m.abs_cycle(10), mode_word(MODE_LOC, 4, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1),
                '0);
    m.predict();
    expect_eq("APPLY taken", m.applies[0].error, ERR_NONE);
    expect_eq("APPLY pending from", m.applies[0].pending_from, m.abs_cycle(8));
    expect_eq("APPLY copy", m.applies[0].copy_cycle, m.abs_cycle(16));
    expect_eq("APPLY pending clear", m.applies[0].pending_clear, m.abs_cycle(17));
    expect_eq("second APPLY refused", m.applies[1].error, ERR_APPLY_PENDING);
    foreach (shift_cycles[i]) begin
      expect_eq($sformatf("APPLY new divider strobe %0d", i), m.strobes[4+i].cycle, m.abs_cycle(
                shift_cycles[i]));
    end
    expect_eq("APPLY launch", m.gate_en(m.abs_cycle(31)), 4'h1);
    expect_eq("START check status", m.status_at(m.abs_cycle(2)), 32'h160);
    expect_eq("busy status", m.status_at(m.abs_cycle(5)), 32'h061);
    expect_eq("APPLY check status", m.status_at(m.abs_cycle(7)), 32'h161);
    expect_eq("APPLY pending status", m.status_at(m.abs_cycle(8)), 32'h0e1);
    expect_eq("APPLY pending at the copy", m.status_at(m.abs_cycle(16)), 32'h0e1);
    expect_eq("APPLY pending cleared", m.status_at(m.abs_cycle(17)), 32'h061);
    expect_eq("staged write locked while pending", m.staged_locked(m.abs_cycle(16)), 1);
    expect_eq("staged write open after the copy", m.staged_locked(m.abs_cycle(17)), 0);
    expect_eq("staged write open before the APPLY check", m.staged_locked(m.abs_cycle(5)), 0);
    expect_eq("done status", m.status_at(m.end_cycle), 32'h066);
    expect_eq("APPLY error", m.error_end, ERR_APPLY_PENDING);
    expect_eq("APPLY irq", m.irq_status_end[IRQ_ERROR], 1);
  endtask

  // PATTERN and the live MISR read in the middle of the LOC run of test_loc_timeline
  task automatic test_live_reads();
    pl_tb_model m = small_run(
        mode_word(MODE_LOC, 2, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), 5, 2, 1
    );
    string expected;
    bit [63:0] value;
    bit [63:0] unknown;
    m.predict();

    // Windows end with run cycles 19 and 32, so the counts read from 20 and 33
    expect_eq("PATTERN before the first window ends", m.pattern_fits(m.abs_cycle(19), 0, expected),
              1);
    expect_eq("PATTERN early at 19", m.pattern_fits(m.abs_cycle(19), 1, expected), 0);
    expect_eq("PATTERN late at 20", m.pattern_fits(m.abs_cycle(20), 0, expected), 0);
    expect_eq("PATTERN 1 after the window", m.pattern_fits(m.abs_cycle(20), 1, expected), 1);
    expect_eq("PATTERN 1 in the second load", m.pattern_fits(m.abs_cycle(30), 1, expected), 1);
    expect_eq("PATTERN 1 at the end of the second window", m.pattern_fits(
              m.abs_cycle(32), 1, expected), 1);
    expect_eq("PATTERN 2 after the second window", m.pattern_fits(m.abs_cycle(33), 2, expected), 1);
    expect_eq("PATTERN 2 in the final unload", m.pattern_fits(m.abs_cycle(34), 2, expected), 1);
    expect_eq("PATTERN at the end", m.pattern_fits(m.end_cycle, 2, expected), 1);
    expect_eq("PATTERN over the count", m.pattern_fits(m.end_cycle, 3, expected), 0);
    m.prev_known   = 1;
    m.prev_pattern = 7;
    expect_eq("PATTERN of the last run in the check", m.pattern_fits(m.abs_cycle(2), 7, expected),
              1);
    expect_eq("PATTERN cleared early", m.pattern_fits(m.abs_cycle(2), 0, expected), 0);
    expect_eq("PATTERN before the START", m.pattern_fits(m.start_cycle, 7, expected), 1);
    expect_eq("PATTERN cleared after the check", m.pattern_fits(m.abs_cycle(3), 0, expected), 1);
    expect_eq("PATTERN of the last run after the check", m.pattern_fits(m.abs_cycle(3), 7, expected
              ), 0);

    // A refused START leaves the last run's count
    m = small_run(mode_word(MODE_LOC, 0, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), 5, 2, 1);
    m.prev_known = 1;
    m.prev_pattern = 7;
    m.predict();
    expect_eq("PATTERN after a refused START", m.pattern_fits(m.abs_cycle(5), 7, expected), 1);

    // The first compacted strobe is in run cycle 21 and the interval closes with the one in 29
    void'(m.misr_at(m.abs_cycle(23), value, unknown));
    expect_eq("MISR before the first strobe", value, 0);
    void'(m.misr_at(m.abs_cycle(24), value, unknown));
    expect_eq("MISR after the first strobe", value, m.strobes[5].misr);
    void'(m.misr_at(m.abs_cycle(32), value, unknown));
    expect_eq("MISR with the closing strobe", value, m.sigs[0].value);
    void'(m.misr_at(m.abs_cycle(33), value, unknown));
    expect_eq("MISR after the signature", value, 0);
    void'(m.misr_at(m.abs_cycle(37), value, unknown));
    expect_eq("MISR in the final unload", value, m.strobes[10].misr);
    void'(m.sig_at(m.abs_cycle(32), value, unknown));
    expect_eq("SIG in the cycle of the signature", value, 0);
    void'(m.sig_at(m.abs_cycle(33), value, unknown));
    expect_eq("SIG after the signature", value, m.sigs[0].value);
  endtask

  // Two refusals in one cycle: a check result before START_BUSY, START_BUSY before
  // APPLY_PENDING, and every one before CFG_LOCKED
  task automatic test_error_order();
    pl_tb_model m;
    err_code_e code;
    bit irq;

    for (int offset = 2; offset <= 3; offset++) begin
      m = small_run(mode_word(MODE_LOC, 0, 0, 0, 0), domain_word(4'h1, 1, 1, 1, 1), 8, 1, 1);
      m.add_start(m.start_cycle + offset);
      m.predict();
      expect_eq($sformatf("START refused by its check, START at +%0d", offset), m.error_end,
                (offset == 2) ? ERR_DIVIDER : ERR_START_BUSY);
      m.error_at(m.start_cycle + 4, code, irq);
      expect_eq($sformatf("ERROR before the check result, START at +%0d", offset), code, ERR_NONE);
      m.error_at(m.start_cycle + 5, code, irq);
      expect_eq($sformatf("ERROR from a + 5, START at +%0d", offset), code, ERR_DIVIDER);
      expect_eq("IRQ from a + 5", irq, 1);

      m = small_run(mode_word(MODE_LOC, 2, 0, 0, 0), domain_word(4'h1, 1, 1, 1, 1), 8, 1, 1);
      m.tm_ready = 0;
      m.add_start(m.start_cycle + offset);
      m.predict();
      expect_eq($sformatf("START_NO_TM, START at +%0d", offset), m.error_end,
                (offset == 2) ? ERR_START_NO_TM : ERR_START_BUSY);
    end

    // START_BUSY shows from a + 3
    m = small_run(mode_word(MODE_LOC, 0, 0, 0, 0), domain_word(4'h1, 1, 1, 1, 1), 8, 1, 1);
    m.add_start(m.start_cycle + 1);
    m.predict();
    m.error_at(m.start_cycle + 3, code, irq);
    expect_eq("ERROR before START_BUSY", code, ERR_NONE);
    m.error_at(m.start_cycle + 4, code, irq);
    expect_eq("START_BUSY from a + 3", code, ERR_START_BUSY);
    expect_eq("IRQ with START_BUSY", irq, 1);
    m.error_at(m.start_cycle + 6, code, irq);
    expect_eq("check result after START_BUSY", code, ERR_DIVIDER);

    // A locked write in the check shows first and the result replaces it
    m = small_run(mode_word(MODE_LOC, 0, 0, 0, 0), domain_word(4'h1, 1, 1, 1, 1), 8, 1, 1);
    m.add_staged_write(m.start_cycle + 3);
    m.add_staged_write(m.start_cycle + 5);
    m.predict();
    expect_eq("staged write locked in run cycle 2", m.staged_locked(m.start_cycle + 3), 1);
    expect_eq("staged write open after a refused START", m.staged_locked(m.start_cycle + 5), 0);
    m.error_at(m.start_cycle + 3, code, irq);
    expect_eq("ERROR before the locked write", code, ERR_NONE);
    m.error_at(m.start_cycle + 4, code, irq);
    expect_eq("ERROR after the locked write", code, ERR_CFG_LOCKED);
    expect_eq("IRQ after the locked write", irq, 1);
    m.error_at(m.start_cycle + 5, code, irq);
    expect_eq("ERROR with the check result", code, ERR_DIVIDER);

    // A clear in the cycle the refusal is latched leaves both set
    for (int offset = 4; offset <= 5; offset++) begin
      m = small_run(mode_word(MODE_LOC, 0, 0, 0, 0), domain_word(4'h1, 1, 1, 1, 1), 8, 1, 1);
      m.add_error_clear(m.start_cycle + offset);
      m.predict();
      expect_eq($sformatf("ERROR with a clear at +%0d", offset), m.error_end,
                (offset == 4) ? ERR_DIVIDER : ERR_NONE);
      expect_eq($sformatf("IRQ with a clear at +%0d", offset), m.irq_status_end[IRQ_ERROR],
                offset == 4);
    end

    // A second APPLY while the first is still being checked
    m = small_run(mode_word(MODE_LOC, 2, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), 4, 3, 1);
    m.add_apply(m.abs_cycle(5), mode_word(MODE_LOS, 2, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), '0);
    m.add_apply(m.abs_cycle(7), mode_word(MODE_LOC, 2, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), '0);
    m.add_staged_write(m.abs_cycle(9));
    m.predict();
    expect_eq("APPLY of another launch mode", m.applies[0].error, ERR_MODE_INVALID);
    expect_eq("APPLY in its check", m.applies[1].error, ERR_APPLY_PENDING);
    expect_eq("CHECKING of the first APPLY", m.status_at(m.abs_cycle(7)), 32'h161);
    expect_eq("no CHECKING after the second APPLY", m.status_at(m.abs_cycle(8)), 32'h061);
    expect_eq("staged write after the first check", m.staged_locked(m.abs_cycle(9)), 0);
    m.error_at(m.abs_cycle(9), code, irq);
    expect_eq("no refusal before the meeting", code, ERR_NONE);
    m.error_at(m.abs_cycle(10), code, irq);
    expect_eq("check result kept", code, ERR_MODE_INVALID);
    expect_eq("check result at the end", m.error_end, ERR_MODE_INVALID);

    // START and APPLY in one write while an APPLY is pending
    m = small_run(mode_word(MODE_LOC, 2, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), 4, 3, 1);
    m.add_apply(m.abs_cycle(5), mode_word(MODE_LOC, 2, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), '0);
    m.add_apply(m.abs_cycle(9), mode_word(MODE_LOC, 2, 0, 1, 0), domain_word(4'h1, 1, 1, 1, 1), '0);
    m.add_start(m.abs_cycle(9));
    m.predict();
    expect_eq("APPLY while pending", m.applies[1].error, ERR_APPLY_PENDING);
    expect_eq("no CHECKING after START_BUSY and APPLY_PENDING", m.status_at(m.abs_cycle(10)),
              32'h0e1);
    m.error_at(m.abs_cycle(11), code, irq);
    expect_eq("nothing before a + 3", code, ERR_NONE);
    m.error_at(m.abs_cycle(12), code, irq);
    expect_eq("START_BUSY before APPLY_PENDING", code, ERR_START_BUSY);
  endtask

  // Top-up: channel seeds and data beats reach the generator as the Stimulus rules say
  task automatic test_topup();
    cycle_source source = new();
    pl_tb_model m = small_run(
        mode_word(MODE_LOC, 2, 0, 0, 0) | (1 << TOPUP_BIT), domain_word(4'h1, 1, 1, 1, 1), 8, 1, 1
    );
    bit [63:0] seed0 = '0;
    bit [63:0] seed1 = '0;
    bit [63:0] state;
    bit [7:0] data[$];
    m.chan = source;
    m.predict();
    expect_eq("top-up start", m.start_error, ERR_NONE);
    expect_eq("top-up first shift", m.strobes[0].cycle, m.abs_cycle(16));
    for (int b = 0; b < 8; b++) begin
      seed0[8*b+:8] = source.value(m.abs_cycle(4 + b));
      seed1[8*b+:8] = source.value(m.abs_cycle(16 + 2 * b));
      expect_eq($sformatf("prologue seed beat %0d kind", b), m.chan_in_kind(m.abs_cycle(4 + b)),
                BEAT_SEED);
      expect_eq($sformatf("load seed beat %0d kind", b), m.chan_in_kind(m.abs_cycle(16 + 2 * b)),
                BEAT_SEED);
      expect_eq($sformatf("data beat %0d kind", b), m.chan_in_kind(m.abs_cycle(17 + 2 * b)),
                BEAT_DATA);
    end
    expect_eq("idle kind before the prologue beats", m.chan_in_kind(m.abs_cycle(3)), BEAT_NONE);
    expect_eq("idle kind before the first strobe", m.chan_in_kind(m.abs_cycle(15)), BEAT_NONE);
    expect_eq("last strobe of the final unload", m.strobes[15].cycle, m.abs_cycle(48));
    expect_eq("data beat of the last strobe", m.chan_in_kind(m.abs_cycle(49)), BEAT_DATA);

    state = 64'h1 ^ seed0;
    for (int j = 0; j < 16; j++) begin
      bit [63:0] applied = (j == 8) ? state ^ seed1 : state;
      expect_vec($sformatf("top-up slice %0d", j), m.strobes[j].slice, pl_tb_slice(applied));
      state = pl_tb_ring_step(applied) ^ ((j >= 2) ? pl_tb_inject(data[j-2]) : 64'h0);
      data.push_back(source.value(m.strobes[j].cycle + 1));
    end
  endtask

  // An abort acting in cycle x samples the prologue seed beats up to x and none after it
  task automatic test_topup_abort();
    for (int x = 3; x <= 12; x++) begin
      cycle_source source = new();
      pl_tb_model m = small_run(
          mode_word(MODE_LOC, 2, 0, 0, 0) | (1 << TOPUP_BIT), domain_word(4'h1, 1, 1, 1, 1), 8, 1, 1
      );
      bit acts = x >= 5;
      m.chan = source;
      m.add_abort(m.abs_cycle(x - 2));
      m.predict();
      expect_eq($sformatf("abort acting in %0d taken", x), m.aborted, acts);
      for (int r = 3; r <= 12; r++) begin
        bit sampled = r >= 4 && r <= 11 && (!acts || r <= x);
        expect_eq($sformatf("abort acting in %0d, kind in run cycle %0d", x, r), m.chan_in_kind(
                  m.abs_cycle(r)), sampled ? BEAT_SEED : BEAT_NONE);
      end
      if (acts) begin
        expect_eq($sformatf("abort acting in %0d, no strobe", x), m.strobes.size(), 0);
        expect_eq($sformatf("abort acting in %0d, BUSY clears", x), m.end_cycle, m.abs_cycle(x + 3
                  ));
      end
    end
  endtask

  // Model chains against a direct computation of load, launch, capture and unload
  task automatic test_chains();
    pl_tb_model m = small_run(
        mode_word(MODE_LOC, 3, 0, 0, 0), domain_word(4'h1, 2, 1, 1, 1), 256, 1, 1
    );
    int chains[$] = '{16, 17, 20, 23, 24, 255};
    m.allow_unmasked_x = 0;
    m.predict();
    foreach (chains[i]) begin
      int c = chains[i];
      int length = 256 - (c % 8);
      bit [255:0] cells = '0;
      for (int i = 0; i < length; i++) cells[i] = m.strobes[255-i].slice[c];
      if (c % 4 == 0) cells = func_step(func_step(cells, length), length);
      for (int k = 0; k < 256; k++) begin
        bit expected = (k < length) ? cells[length-1-k] : m.strobes[256+k-length].slice[c];
        expect_eq($sformatf("chain %0d unload bit %0d", c, k), m.strobes[256+k].so[c], expected);
        expect_eq($sformatf("chain %0d unload X %0d", c, k), m.strobes[256+k].so_x[c], 0);
      end
    end
    expect_eq("chain run signature count", m.sigs.size(), 1);
    expect_eq("chain run MISR X", m.sigs[0].value_x, 0);
  endtask

  // Run cycle count against the overhead formulas over random accepted configurations
  task automatic test_overhead_sweep();
    int accepted = 0;
    for (int i = 0; i < 400; i++) begin
      bit [31:0] mode;
      bit [31:0] domains;
      int length = $urandom_range(2, 12);
      int patterns = $urandom_range(1, 3);
      launch_mode_e launch = launch_mode_e'($urandom_range(0, 2));
      pl_tb_model m;
      pl_tb_pat_t pat;
      int first;
      int shift_cycles;
      mode = mode_word(
          launch,
          $urandom_range(
              1, 8
          ),
          $urandom_range(
              0, 1
          ),
          $urandom_range(
              0, 3
          ),
          $urandom_range(
              0, 3)
      );
      domains = domain_word(
          4'($urandom_range(
              1, 15
          )),
          $urandom_range(
              1, 4
          ),
          $urandom_range(
              1, 4
          ),
          $urandom_range(
              1, 4
          ),
          $urandom_range(
              1, 4)
      );
      m = small_run(mode, domains, length, patterns, patterns);
      m.predict();
      if (m.start_error != ERR_NONE) continue;
      accepted++;
      pat = m.cfgs[0];
      first = 8 + ((launch == MODE_ES) ? pat.hu_settle : 0);
      shift_cycles = length * pat.divider * ((launch == MODE_ES) ? 2 : 1);
      expect_eq($sformatf("sweep %0d overhead limit", i), pl_tb_model_cfg::overhead(pat) <= 12, 1);
      expect_eq($sformatf(
                "sweep %0d run cycles (mode 0x%0h domain 0x%0h L %0d N %0d)",
                i,
                mode,
                domains,
                length,
                patterns
                ), m.run_cycles, first + patterns * (shift_cycles + pl_tb_model_cfg::overhead(pat
                )) + (length - 1) * pat.divider + DONE_LATENCY);
    end
    if (accepted < 100) begin
      $display("MISMATCH sweep accepted only %0d configurations", accepted);
      errors++;
    end
  endtask

  // Per-pattern masks through the channels, and the mask in force at each unload
  task automatic test_masks();
    cycle_source source = new();
    pl_tb_model m = small_run(
        mode_word(MODE_LOC, 2, 0, 0, 0) | (1 << PPM_BIT), domain_word(4'h1, 1, 1, 1, 1), 40, 2, 2
    );
    bit [255:0] expected[2];
    int starts[2];
    m.chan = source;
    m.predict();
    expect_eq("masks start", m.start_error, ERR_NONE);
    starts[0] = 8;
    starts[1] = m.events[0].next_load;
    for (int n = 0; n < 2; n++) begin
      expected[n] = 256'hffff;
      for (int b = 0; b < 32; b++) begin
        expected[n][8*b+:8] |= source.value(m.abs_cycle(starts[n] + 2 * b));
        expect_eq($sformatf("pattern %0d mask beat %0d kind", n, b), m.chan_in_kind(
                  m.abs_cycle(starts[n] + 2 * b)), BEAT_MASK);
        expect_eq($sformatf("pattern %0d second clock %0d kind", n, b), m.chan_in_kind(
                  m.abs_cycle(starts[n] + 2 * b + 1)), BEAT_NONE);
      end
    end
    expect_eq("no beat after the mask beats", m.chan_in_kind(m.abs_cycle(starts[0] + 64)),
              BEAT_NONE);
    expect_vec("unload of pattern 0 masked by its own mask", m.strobes[40].mask, expected[0]);
    expect_vec("unload of pattern 1 masked by its own mask", m.strobes[119].mask, expected[1]);
  endtask

  // APPLY of a new static mask: the old pattern's response keeps the old mask
  task automatic test_apply_mask();
    pl_tb_model m = small_run(
        mode_word(MODE_LOC, 2, 0, 0, 0), domain_word(4'h1, 1, 1, 1, 1), 4, 3, 3
    );
    m.static_mask = 256'h0000_ffff;
    m.add_apply(m.abs_cycle(20), mode_word(MODE_LOC, 2, 0, 0, 0), domain_word(4'h3, 1, 1, 1, 1),
                256'h00ff_ffff);
    m.predict();
    expect_eq("mask APPLY copy at the second boundary", m.applies[0].copy_cycle, m.abs_cycle(
              m.events[1].boundary));
    expect_vec("response 0 mask", m.strobes[4].mask, 256'h0000_ffff);
    expect_vec("response 1 mask", m.strobes[8].mask, 256'h0000_ffff);
    expect_vec("response 2 mask", m.strobes[12].mask, 256'h00ff_ffff);
    expect_eq("new domain set launches", m.gate_en(m.abs_cycle(m.events[2].window_start)), 4'h3);
    expect_eq("old domain set launches", m.gate_en(m.abs_cycle(m.events[1].window_start)), 4'h1);
  endtask

  // Unknown cells beyond L reach the first compacted unload unless masked
  task automatic test_x_tracking();
    pl_tb_model m = small_run(
        mode_word(MODE_LOC, 2, 0, 0, 0), domain_word(4'hf, 1, 1, 1, 1), 250, 2, 1
    );
    bit [255:0] long_chains = '0;
    m.predict();
    expect_eq("chains longer than L give X", m.unmasked_x > 0, 1);
    expect_eq("X reaches the first signature", m.sigs[0].value_x != 0, 1);
    expect_eq("second interval is clean", m.sigs[1].value_x, 0);

    for (int c = 16; c < 256; c++) long_chains[c] = (c % 8) < 6;
    m = small_run(mode_word(MODE_LOC, 2, 0, 0, 0), domain_word(4'hf, 1, 1, 1, 1), 250, 2, 1);
    m.static_mask = 256'hffff | long_chains;
    m.allow_unmasked_x = 0;
    m.predict();
    expect_eq("masked long chains", m.unmasked_x, 0);
  endtask

  // Channel scan-out, compare and a short last interval
  task automatic test_compare();
    pl_tb_model m = small_run(
        mode_word(
            MODE_LOC, 2, 0, 0, 0, 1
        ) | (1 << SCANOUT_BIT),
        domain_word(
            4'h1, 1, 1, 1, 1
        ),
        256,
        3,
        2
    );
    bit valid;
    bit [7:0] value;
    m.allow_unmasked_x = 0;
    foreach (m.checkpoint[k]) m.checkpoint[k] = '0;
    m.predict();
    expect_eq("short interval count", m.sigs.size(), 2);
    expect_eq("interval 0 closed by the third load", m.sigs[0].cycle, m.strobes[767].cycle + 3);
    expect_eq("interval 1 closed by the final unload", m.sigs[1].cycle, m.strobes[1023].cycle + 3);
    expect_eq("compare fails", m.fail_end, 1);
    expect_eq("compare result", m.result_end, 32'h0001_8002);
    expect_eq("compare status", m.status_end, 32'h0000_006a);

    m.chan_out(m.strobes[300].cycle + 3, valid, value);
    expect_eq("scan-out low half valid", valid, 1);
    expect_eq("scan-out low half", value, m.strobes[300].y[7:0]);
    m.chan_out(m.strobes[300].cycle + 4, valid, value);
    expect_eq("scan-out high half", value, m.strobes[300].y[15:8]);
    m.chan_out(m.strobes[3].cycle + 3, valid, value);
    expect_eq("no scan-out for the first load", valid, 0);

    m.checkpoint[0] = m.sigs[0].value;
    m.checkpoint[1] = m.sigs[1].value ^ 64'h1;
    m.predict();
    expect_eq("second interval fails", m.result_end, 32'h0001_8101);
    m.checkpoint[1] = m.sigs[1].value;
    m.predict();
    expect_eq("compare passes", m.pass_end, 1);
    expect_eq("compare passes result", m.result_end, 32'h0001_0000);
  endtask

  // Test-mode entry and exit with pipelines of 2 and a settle window of 3
  task automatic test_test_mode();
    pl_tb_model_tm tm = new(2, 2);
    tm.add(1, 200, 3);
    tm.add(0, 300, 3);
    expect_eq("entry gate before", tm.gate_en(201), 4'hf);
    expect_eq("entry gate low", tm.gate_en(202), 4'h0);
    expect_eq("entry scan_en", tm.scan_en(202), 4'hf);
    expect_eq("entry se_cell before", tm.se_cell(203), 4'h0);
    expect_eq("entry se_cell", tm.se_cell(204), 4'hf);
    expect_eq("entry active", tm.tm_active(202), 1);
    expect_eq("entry not ready", tm.tm_ready(206), 0);
    expect_eq("entry ready", tm.tm_ready(207), 1);
    expect_eq("exit ready clears", tm.tm_ready(302), 0);
    expect_eq("exit scan_en", tm.scan_en(302), 4'h0);
    expect_eq("exit gate still low", tm.gate_en(306), 4'h0);
    expect_eq("exit gate high", tm.gate_en(307), 4'hf);
    expect_eq("exit active until", tm.tm_active(306), 1);
    expect_eq("exit active clears", tm.tm_active(307), 0);

    // Entry written during the exit waits for it and acts as if written in 306, one cycle before
    // the exit reaches off in 307, so the gates are high in 307 only
    tm.add(1, 302, 3);
    expect_eq("late entry waits", tm.gate_en(306), 4'h0);
    expect_eq("late entry gate high", tm.gate_en(307), 4'hf);
    expect_eq("late entry gate low", tm.gate_en(308), 4'h0);
    expect_eq("late entry active", tm.tm_active(308), 1);
    expect_eq("late entry not ready", tm.tm_ready(312), 0);
    expect_eq("late entry ready", tm.tm_ready(313), 1);
  endtask

  initial begin
    test_test_mode();
    test_generator();
    test_misr();
    test_placement();
    test_checks();

    // The timelines below were worked out by hand on loads shorter than the block accepts
    pl_tb_model_cfg::min_chain_len = 1;
    test_loc_timeline();
    test_stagger_timeline();
    test_los_timeline();
    test_los_stagger();
    test_es_timeline();
    test_abort();
    test_abort_modes();
    test_apply();
    test_live_reads();
    test_error_order();
    test_topup();
    test_topup_abort();
    test_chains();
    test_masks();
    test_apply_mask();
    test_x_tracking();
    test_compare();
    test_overhead_sweep();

    if (errors != 0) $fatal(1, "TEST FAILED: %0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

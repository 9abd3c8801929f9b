// Random run configuration

class pl_tb_cfg;

  // Build the configuration is drawn for
  bit hold_latch_en = 1'b1;
  bit decomp_en = 1'b1;
  bit mask_en = 1'b1;

  // Test knobs
  bit [2:0] allowed_modes = 3'b001;
  bit unmask_x_chains = 1'b0;
  bit mask_demo = 1'b0;
  int unsigned min_patterns = 1;
  int unsigned max_patterns = 4;
  int unsigned max_extra_masks = 8;

  rand bit [63:0] seed;
  rand bit [1:0] mode;
  rand bit [3:0] divider;
  rand bit [3:0] domain_en;
  rand bit [1:0] spacing_m1[NUM_DOMAINS];
  rand bit stagger;
  rand bit [2:0] se_settle;
  rand bit [2:0] hu_settle;
  rand bit [8:0] chain_len;
  rand bit [23:0] pattern_count;
  rand bit [15:0] interval_len;
  rand bit compare;
  rand bit [3:0] extra_masks;
  bit [NUM_CHAINS-1:0] static_mask;

  // Channel features stay off unless a test turns them on, so the draws of other tests keep
  // their values
  bit topup = 1'b0;
  bit ppm = 1'b0;
  bit scanout = 1'b0;

  constraint c_mode {
    mode inside {[0 : 2]};
    ((allowed_modes >> mode) & 3'b001) != 0;
  }
  constraint c_divider {
    divider dist {
      1 := 2,
      2 := 3,
      [3 : 8] :/ 5
    };
  }
  constraint c_domains {domain_en != 0;}
  constraint c_settle {
    se_settle dist {
      0 := 4,
      [1 : 3] :/ 4,
      [4 : 7] :/ 1
    };
    hu_settle dist {
      0 := 4,
      [1 : 3] :/ 4,
      [4 : 7] :/ 1
    };
  }
  constraint c_length {
    chain_len inside {[250 : 256]};
    !mask_en -> chain_len == 256;
  }
  constraint c_patterns {
    pattern_count inside {[min_patterns : max_patterns]};
    interval_len inside {[1 : 4]};
    pattern_count <= 32 * interval_len;
  }
  constraint c_seed {seed != 0;}
  constraint c_masks {extra_masks <= max_extra_masks;}

  // Without a mask unit the X chains must not capture, so their domain stays off
  constraint c_no_mask_x {!mask_en && !unmask_x_chains -> !domain_en[3];}

  function void post_randomize();
    static_mask = '0;
    if (!mask_en) return;
    if (!unmask_x_chains) begin
      static_mask[14] = 1'b1;
      static_mask[15] = 1'b1;
    end
    if (mask_demo) static_mask[15:0] = '1;

    // Model chains longer than L keep unknown cells through the first unload
    for (int c = 16; c < NUM_CHAINS; c++) begin
      if (NUM_CHAINS - (c % 8) > int'(chain_len)) static_mask[c] = 1'b1;
    end
    // The index goes through a variable because Verilator evaluates a side-effecting index
    // expression once per word it touches
    for (int i = 0; i < int'(extra_masks); i++) begin
      int unsigned chain = 16 + ($urandom % (NUM_CHAINS - 16));
      static_mask[chain] = 1'b1;
    end
  endfunction

  // The channel features need two clocks per shift cycle and room for the mask and seed beats
  function void fit_channels();
    if (!topup && !ppm && !scanout) return;
    if (divider == 1) divider = 4'($urandom_range(MAX_DIVIDER, 2));
    if (ppm && chain_len < MIN_LEN_PPM) chain_len = 9'(MIN_LEN_PPM);
    if (topup && chain_len < MIN_LEN_SEED) chain_len = 9'(MIN_LEN_SEED);
  endfunction

  // Register words as software writes them
  function bit [31:0] mode_word();
    return 32'(mode) | (32'(divider) << DIVIDER_LSB) | (32'(stagger) << STAGGER_BIT)
        | (32'(compare) << COMPARE_BIT) | (32'(se_settle) << SE_SETTLE_LSB)
        | (32'(hu_settle) << HU_SETTLE_LSB) | (32'(ppm) << PPM_BIT) | (32'(topup) << TOPUP_BIT)
        | (32'(scanout) << SCANOUT_BIT);
  endfunction

  function bit [31:0] domain_word();
    bit [31:0] word = 32'(domain_en);
    for (int d = 0; d < NUM_DOMAINS; d++) word |= 32'(spacing_m1[d]) << (SPACING_LSB + 2 * d);
    return word;
  endfunction

  function string describe();
    return $sformatf(
        "mode %0d D %0d domains %b spacings %0d,%0d,%0d,%0d stagger %0d SE %0d HU %0d L %0d N %0d IL %0d compare %0d top-up %0d masks %0d scan-out %0d seed %h masked %0d (word 0 %h)",
        mode,
        divider,
        domain_en,
        spacing_m1[0] + 1,
        spacing_m1[1] + 1,
        spacing_m1[2] + 1,
        spacing_m1[3] + 1,
        stagger,
        se_settle,
        hu_settle,
        chain_len,
        pattern_count,
        interval_len,
        compare,
        topup,
        ppm,
        scanout,
        seed,
        $countones(
            static_mask
        ),
        static_mask[31:0]
    );
  endfunction

endclass

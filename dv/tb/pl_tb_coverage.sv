// Functional cover points of the top-level tests, seen from the block's ports
module pl_tb_coverage
  import pl_lbist_pkg::*;
  import pl_lbist_regmap_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [NUM_DOMAINS-1:0] i_gate_en,
    input logic [NUM_DOMAINS-1:0] i_se_cell,
    input logic [NUM_DOMAINS-1:0] i_hu_cell,
    input logic                   i_psel,
    input logic                   i_penable,
    input logic                   i_pwrite,
    input logic [     ADDR_W-1:0] i_paddr,
    input logic [     DATA_W-1:0] i_pwdata,
    input logic                   i_pready,
    input logic                   i_pslverr,
    input logic                   i_tck,
    input logic                   i_tdr_select,
    input logic                   i_tdr_shift,
    input logic                   i_tdr_update,
    input logic                   i_tdi,
    input logic                   i_async_in
);

  localparam int unsigned TDR_WIDTH = 47;
  localparam int unsigned RUN_GAP = 32;
  localparam int unsigned X_CHAIN_DOMAIN = 3;

  default clocking @(posedge i_clk);
  endclocking

  // Requests taken from the test data register
  logic [TDR_WIDTH-1:0] tdr_shift_r;
  logic [1:0] tdr_op;
  logic [ADDR_W-1:0] tdr_addr;
  logic tdr_take;

  always_ff @(posedge i_tck) begin
    if (i_tdr_select && i_tdr_shift) tdr_shift_r <= {i_tdi, tdr_shift_r[TDR_WIDTH-1:1]};
  end

  assign tdr_op   = tdr_shift_r[1:0];
  assign tdr_addr = tdr_shift_r[14:3];
  assign tdr_take = i_tdr_select && i_tdr_update;

  // TDR writes reach i_clk through a toggle. We do not follow their data, so a TDR write only
  // marks its register unknown, and a run configured or started through the TDR is not counted.
  logic tdr_write_toggle_r = 1'b0;
  logic [ADDR_W-1:0] tdr_write_addr_r;
  logic [2:0] tdr_write_sync_r = '0;
  logic tdr_write;

  always_ff @(posedge i_tck) begin
    if (tdr_take && tdr_op == 2'd2) begin
      tdr_write_toggle_r <= !tdr_write_toggle_r;
      tdr_write_addr_r   <= tdr_addr;
    end
  end

  always_ff @(posedge i_clk) tdr_write_sync_r <= {tdr_write_sync_r[1:0], tdr_write_toggle_r};

  assign tdr_write = tdr_write_sync_r[2] != tdr_write_sync_r[1];

  // Registers as written over APB, each with a flag that no TDR write has touched it since
  localparam int unsigned SHADOW_COUNT = 5 + STATIC_MASK_WORDS;
  localparam int unsigned SHADOW_MODE = 0;
  localparam int unsigned SHADOW_DOMAIN = 1;
  localparam int unsigned SHADOW_SEED_LO = 2;
  localparam int unsigned SHADOW_SEED_HI = 3;
  localparam int unsigned SHADOW_TEST_MODE = 4;
  localparam int unsigned SHADOW_MASK0 = 5;

  logic apb_write;
  logic [DATA_W-1:0] mode_r;
  logic [DATA_W-1:0] domain_r;
  logic [2*DATA_W-1:0] seed_r;
  logic [STATIC_MASK_WORDS-1:0][DATA_W-1:0] mask_r;
  logic test_mode_r;
  logic [SHADOW_COUNT-1:0] known_r;
  logic start;
  logic apply;
  logic tdr_control;
  logic abort_written_r;
  logic abort_acts_r;

  function automatic int shadow_of(logic [ADDR_W-1:0] addr);
    case (addr)
      REG_CFG_MODE: return SHADOW_MODE;
      REG_CFG_DOMAIN: return SHADOW_DOMAIN;
      REG_CFG_SEED_LO: return SHADOW_SEED_LO;
      REG_CFG_SEED_HI: return SHADOW_SEED_HI;
      REG_TEST_MODE: return SHADOW_TEST_MODE;
      default: begin
        if (addr[ADDR_W-1:5] == REG_STATIC_MASK0[ADDR_W-1:5]) return SHADOW_MASK0 + int'(addr[4:2]);
        return -1;
      end
    endcase
  endfunction

  assign apb_write = i_rst_n && i_psel && i_penable && i_pready && i_pwrite && !i_pslverr;
  assign start = apb_write && i_paddr == REG_CTRL && i_pwdata[CTRL_START] && !i_pwdata[CTRL_ABORT];
  assign apply = apb_write && i_paddr == REG_CTRL && i_pwdata[CTRL_APPLY];
  assign tdr_control = tdr_write &&
      (tdr_write_addr_r == REG_CTRL || tdr_write_addr_r == REG_TEST_MODE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= 32'h0000_0010;
      domain_r <= 32'h0000_000f;
      seed_r <= 64'd1;
      mask_r <= '0;
      test_mode_r <= 1'b0;
      known_r <= '1;
    end else begin
      if (apb_write) begin
        case (i_paddr)
          REG_CFG_MODE: mode_r <= i_pwdata;
          REG_CFG_DOMAIN: domain_r <= i_pwdata;
          REG_CFG_SEED_LO: seed_r[31:0] <= i_pwdata;
          REG_CFG_SEED_HI: seed_r[63:32] <= i_pwdata;
          REG_TEST_MODE: test_mode_r <= i_pwdata[0];
          default: begin
            if (i_paddr[ADDR_W-1:5] == REG_STATIC_MASK0[ADDR_W-1:5]) begin
              mask_r[i_paddr[4:2]] <= i_pwdata;
            end
          end
        endcase
        if (shadow_of(i_paddr) >= 0) known_r[shadow_of(i_paddr)] <= 1'b1;
      end
      if (tdr_write && shadow_of(tdr_write_addr_r) >= 0) begin
        known_r[shadow_of(tdr_write_addr_r)] <= 1'b0;
      end
    end
  end

  // An ABORT written in cycle a acts in cycle a + 2
  always_ff @(posedge i_clk) begin
    abort_written_r <= apb_write && i_paddr == REG_CTRL && i_pwdata[CTRL_ABORT];
    abort_acts_r <= abort_written_r;
  end

  // Configuration of the run, taken at START
  launch_mode_e run_mode_r;
  logic [DIV_W-1:0] run_divider_r;
  logic [NUM_DOMAINS-1:0] run_domains_r;
  logic [NUM_DOMAINS-1:0][SPACING_W-1:0] run_spacing_m1_r;
  logic run_stagger_r;
  logic run_ppm_r;
  logic run_topup_r;
  logic run_x_masked_r;
  logic run_extra_masked_r;
  logic run_no_mask_r;
  logic [2*DATA_W-1:0] run_seed_r;
  logic run_seed_default_r;
  logic run_seed_new_r;
  logic run_started_r;

  // An APPLY changes the run's configuration at a pattern boundary that the ports do not show,
  // so the rest of that run is not counted either
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !test_mode_r || apply || tdr_control) run_started_r <= 1'b0;
    else if (start) run_started_r <= known_r == '1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_seed_r <= 64'd1;
    end else if (start) begin
      run_mode_r <= launch_mode_e'(mode_r[MODE_LSB+:2]);
      run_divider_r <= mode_r[DIVIDER_LSB+:DIV_W];
      run_domains_r <= domain_r[DOMAIN_EN_LSB+:NUM_DOMAINS];
      run_spacing_m1_r <= domain_r[SPACING_LSB+:NUM_DOMAINS*SPACING_W];
      run_stagger_r <= mode_r[STAGGER_BIT];
      run_ppm_r <= mode_r[PPM_BIT];
      run_topup_r <= mode_r[TOPUP_BIT];
      run_x_masked_r <= mask_r[0][14] && mask_r[0][15];
      run_extra_masked_r <= (mask_r[0] & ~32'h0000_c000) != 0 || mask_r[STATIC_MASK_WORDS-1:1] != 0;
      run_no_mask_r <= mask_r == '0;
      run_seed_default_r <= seed_r == 64'd1;
      run_seed_new_r <= seed_r != run_seed_r;
      run_seed_r <= seed_r;
    end
  end

  // Pulses at the cells and the run they belong to. The gate enables are still high in the first
  // cycle of a test-mode entry, so only pulses after a START count.
  logic [NUM_DOMAINS-1:0] func_pulse;
  logic [NUM_DOMAINS-1:0] se_prev_r;
  logic [NUM_DOMAINS-1:0] hu_prev_r;
  logic [NUM_DOMAINS-1:0] se_fall;
  logic [NUM_DOMAINS-1:0] hu_rise;
  int unsigned since_pulse_r;
  logic run_active;

  assign func_pulse = run_started_r ? i_gate_en & ~i_se_cell : '0;
  assign se_fall = se_prev_r & ~i_se_cell;
  assign hu_rise = ~hu_prev_r & i_hu_cell;
  assign run_active = run_started_r && since_pulse_r < RUN_GAP;

  always_ff @(posedge i_clk) begin
    se_prev_r <= i_se_cell;
    hu_prev_r <= i_hu_cell;
    if (!run_started_r && !start) begin
      since_pulse_r <= RUN_GAP;
    end else if (i_gate_en != 0 || start) begin
      since_pulse_r <= 0;
    end else if (since_pulse_r < RUN_GAP) begin
      since_pulse_r <= since_pulse_r + 1;
    end
  end

  // Domains between their launch and their capture pulse
  logic [NUM_DOMAINS-1:0] launch_mark;
  logic [NUM_DOMAINS-1:0] flight_r;
  logic [NUM_DOMAINS-1:0] in_flight;

  always_comb begin
    case (run_mode_r)
      MODE_LOS: launch_mark = se_fall;
      MODE_ES:  launch_mark = hu_rise & ~i_se_cell;
      default:  launch_mark = '0;
    endcase
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_flight
    always_ff @(posedge i_clk) begin
      if (!run_started_r || start || (!se_prev_r[d] && i_se_cell[d])) begin
        flight_r[d] <= 1'b0;
      end else if (func_pulse[d]) begin
        flight_r[d] <= run_mode_r == MODE_LOC && !flight_r[d];
      end else if (launch_mark[d]) begin
        flight_r[d] <= 1'b1;
      end
    end
  end

  assign in_flight = (flight_r | launch_mark) & (run_started_r ? '1 : '0);

  // Reset edge and the X input
  logic rst_prev_n_r;
  logic async_prev_r;
  logic async_toggled_r;
  logic reset_edge;

  // Every register starts from a random value, so nothing counts before a reset cycle is seen
  logic armed_r = 1'b0;

  always_ff @(posedge i_clk) begin
    armed_r <= armed_r || !rst_prev_n_r;
    rst_prev_n_r <= i_rst_n;
    async_prev_r <= i_async_in;
    async_toggled_r <= async_prev_r != i_async_in;
  end

  assign reset_edge = rst_prev_n_r && !i_rst_n;

  // Corner cases
  c_abort_in_flight :
  cover property (armed_r && abort_acts_r && in_flight != 0);

  c_los_divider_1 :
  cover property (armed_r && run_mode_r == MODE_LOS && run_divider_r == 1 && func_pulse != 0);

  c_stagger_disabled :
  cover property (armed_r && run_stagger_r && run_domains_r != 4'hf && $countones(
      run_domains_r
  ) >= 2 && func_pulse != 0);

  c_x_toggle_masked :
  cover property (armed_r && run_x_masked_r && func_pulse[X_CHAIN_DOMAIN] && async_toggled_r);

  c_x_toggle_pattern_masks :
  cover property (armed_r &&
      run_ppm_r && !run_x_masked_r && func_pulse[X_CHAIN_DOMAIN] && async_toggled_r);

  c_tck_sig_read :
  cover property (@(posedge i_tck) armed_r && tdr_take && tdr_op == 2'd1 && run_active &&
      (tdr_addr == REG_SIG_LO || tdr_addr == REG_SIG_HI));

  c_reset_in_capture :
  cover property (armed_r && reset_edge && run_active && (~i_se_cell & run_domains_r) != 0);

  c_reset_in_flight :
  cover property (armed_r && reset_edge && run_active && in_flight != 0);

  // Random configuration axes, sampled at the capture pulses of a run. Each bin is its own
  // cover property because Verilator merges the covers of a generate loop into one point.
  logic capture_now;

  assign capture_now = armed_r && func_pulse != 0;

  c_mode_loc :
  cover property (capture_now && run_mode_r == MODE_LOC);
  c_mode_los :
  cover property (capture_now && run_mode_r == MODE_LOS);
  c_mode_es :
  cover property (capture_now && run_mode_r == MODE_ES);

  c_divider_1 :
  cover property (capture_now && run_divider_r == 1);
  c_divider_2 :
  cover property (capture_now && run_divider_r == 2);
  c_divider_3 :
  cover property (capture_now && run_divider_r == 3);
  c_divider_4 :
  cover property (capture_now && run_divider_r == 4);
  c_divider_5 :
  cover property (capture_now && run_divider_r == 5);
  c_divider_6 :
  cover property (capture_now && run_divider_r == 6);
  c_divider_7 :
  cover property (capture_now && run_divider_r == 7);
  c_divider_8 :
  cover property (capture_now && run_divider_r == 8);

  c_domains_0001 :
  cover property (capture_now && run_domains_r == 4'b0001);
  c_domains_0010 :
  cover property (capture_now && run_domains_r == 4'b0010);
  c_domains_0011 :
  cover property (capture_now && run_domains_r == 4'b0011);
  c_domains_0100 :
  cover property (capture_now && run_domains_r == 4'b0100);
  c_domains_0101 :
  cover property (capture_now && run_domains_r == 4'b0101);
  c_domains_0110 :
  cover property (capture_now && run_domains_r == 4'b0110);
  c_domains_0111 :
  cover property (capture_now && run_domains_r == 4'b0111);
  c_domains_1000 :
  cover property (capture_now && run_domains_r == 4'b1000);
  c_domains_1001 :
  cover property (capture_now && run_domains_r == 4'b1001);
  c_domains_1010 :
  cover property (capture_now && run_domains_r == 4'b1010);
  c_domains_1011 :
  cover property (capture_now && run_domains_r == 4'b1011);
  c_domains_1100 :
  cover property (capture_now && run_domains_r == 4'b1100);
  c_domains_1101 :
  cover property (capture_now && run_domains_r == 4'b1101);
  c_domains_1110 :
  cover property (capture_now && run_domains_r == 4'b1110);
  c_domains_1111 :
  cover property (capture_now && run_domains_r == 4'b1111);

  c_spacing_0_1 :
  cover property (armed_r && func_pulse[0] && run_spacing_m1_r[0] == 0);
  c_spacing_0_2 :
  cover property (armed_r && func_pulse[0] && run_spacing_m1_r[0] == 1);
  c_spacing_0_3 :
  cover property (armed_r && func_pulse[0] && run_spacing_m1_r[0] == 2);
  c_spacing_0_4 :
  cover property (armed_r && func_pulse[0] && run_spacing_m1_r[0] == 3);

  c_spacing_1_1 :
  cover property (armed_r && func_pulse[1] && run_spacing_m1_r[1] == 0);
  c_spacing_1_2 :
  cover property (armed_r && func_pulse[1] && run_spacing_m1_r[1] == 1);
  c_spacing_1_3 :
  cover property (armed_r && func_pulse[1] && run_spacing_m1_r[1] == 2);
  c_spacing_1_4 :
  cover property (armed_r && func_pulse[1] && run_spacing_m1_r[1] == 3);

  c_spacing_2_1 :
  cover property (armed_r && func_pulse[2] && run_spacing_m1_r[2] == 0);
  c_spacing_2_2 :
  cover property (armed_r && func_pulse[2] && run_spacing_m1_r[2] == 1);
  c_spacing_2_3 :
  cover property (armed_r && func_pulse[2] && run_spacing_m1_r[2] == 2);
  c_spacing_2_4 :
  cover property (armed_r && func_pulse[2] && run_spacing_m1_r[2] == 3);

  c_spacing_3_1 :
  cover property (armed_r && func_pulse[3] && run_spacing_m1_r[3] == 0);
  c_spacing_3_2 :
  cover property (armed_r && func_pulse[3] && run_spacing_m1_r[3] == 1);
  c_spacing_3_3 :
  cover property (armed_r && func_pulse[3] && run_spacing_m1_r[3] == 2);
  c_spacing_3_4 :
  cover property (armed_r && func_pulse[3] && run_spacing_m1_r[3] == 3);

  c_stagger_on :
  cover property (armed_r && run_stagger_r && func_pulse != 0);

  c_mask_none :
  cover property (armed_r && run_no_mask_r && func_pulse != 0);

  c_mask_x_chains :
  cover property (armed_r && run_x_masked_r && func_pulse != 0);

  c_mask_extra :
  cover property (armed_r && run_extra_masked_r && func_pulse != 0);

  c_mask_pattern :
  cover property (armed_r && run_ppm_r && func_pulse != 0);

  c_topup :
  cover property (armed_r && run_topup_r && func_pulse != 0);

  c_seed_default :
  cover property (armed_r && run_seed_default_r && func_pulse != 0);

  c_seed_high_word :
  cover property (armed_r && run_seed_r[63:32] != 0 && func_pulse != 0);

  c_seed_changed :
  cover property (armed_r && run_seed_new_r && func_pulse != 0);

endmodule

bind tb_top pl_tb_coverage u_coverage (
    .i_clk(clk),
    .i_rst_n(probe.rst_n),
    .i_gate_en(clk_gate_en),
    .i_se_cell(probe.se_cell),
    .i_hu_cell(probe.hu_cell),
    .i_psel(apb.psel),
    .i_penable(apb.penable),
    .i_pwrite(apb.pwrite),
    .i_paddr(apb.paddr),
    .i_pwdata(apb.pwdata),
    .i_pready(apb.pready),
    .i_pslverr(apb.pslverr),
    .i_tck(tdr.tck),
    .i_tdr_select(tdr.select),
    .i_tdr_shift(tdr.shift),
    .i_tdr_update(tdr.update),
    .i_tdi(tdr.tdi),
    .i_async_in(probe.async_in)
);

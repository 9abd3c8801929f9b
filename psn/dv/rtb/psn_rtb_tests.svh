// Tests of the repair testbench, selected by +TEST

class psn_rtb_tests;

  psn_rtb_env env;

  function new(psn_rtb_env env);
    this.env = env;
  endfunction

  task automatic run(string name);
    case (name)
      "poweron": poweron();
      "command": command();
      "readback": readback();
      "soft": soft_repair();
      "scan_active": scan_active();
      "err_magic", "err_count", "err_crc", "err_order", "err_duplicate", "err_range":
      image_error(name);
      "err_timeout": err_timeout();
      "reset_load": reset_load();
      "node_reset_load": node_reset_load();
      "auto_command": auto_command();
      "auto_refused": auto_refused();
      "refuse_fuse": refuse_command(RCMD_FUSE_BIT);
      "refuse_readback": refuse_command(RCMD_READBACK_BIT);
      "refuse_soft": refuse_command(RCMD_SOFT_BIT);
      "refuse_last": refuse_last();
      "poweron_readback_soft": poweron_readback_soft();
      "command_bits": command_bits();
      "node_reset_readback": node_reset_readback();
      "node_reset_other": node_reset_other();
      "err_ack_stuck": err_ack_stuck();
      "ack_held_last": ack_held_last();
      "ack_held_timeout": ack_held_timeout();
      "ack_rise_edge": ack_rise_edge();
      "ack_fall_edge": ack_fall_edge();
      "fuse_fail_buffer": fuse_fail_buffer();
      "node_reset_enum": node_reset_identify(1'b1);
      "node_reset_identify": node_reset_identify(1'b0);
      "unpaced": unpaced();
      "norepair": norepair();
      "node_missing": node_error(0, RERR_MISSING_NODE);
      "node_not_repair": node_error(1, RERR_NOT_REPAIR);
      "rb_overflow": rb_overflow();
      default: psn_rtb_report::setup_error($sformatf("unknown test %s", name));
    endcase
    psn_rtb_report::finish(name);
  endtask

  // Reset with the strap low and wait for the host's flush
  task automatic quiet_start(int unsigned shape = 2);
    env.set_ring(shape);
    env.preset_chains();
    env.chip_reset(1'b0);
    env.after_reset(1'b0);
    env.wait_flush();
  endtask

  task automatic fuse_repair(output psn_rtb_record_t records[$], input int unsigned percent = 50);
    bit [31:0] image[$];
    psn_rtb_prediction run;
    env.random_image(image, records, percent);
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
  endtask

  task automatic check_host_idle(int unsigned source);
    env.apb.expect_read(HREG_STATUS, 32'(source), 32'h8B, "host STATUS after the run");
    env.apb.expect_read(HREG_ERR, 32'd0, 32'hFF, "host ERR");
  endtask

  // Power-on repair from the strap
  task automatic poweron();
    bit [31:0] image[$];
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    env.set_ring(2);
    env.preset_chains();
    env.random_image(image, records, 60);
    env.fuse.load(image);
    env.fuse.timeout_word = -1;
    env.mon.clear();
    env.chip_reset(1'b1);
    env.after_reset();
    env.repair(RUN_FUSE, image, 1'b1, -1, run);
    check_host_idle(SRC_PINS);
  endtask

  // Two repairs on the register command; the second clears what the first set
  task automatic command();
    psn_rtb_record_t records[$];
    psn_rtb_word_t words[$];
    psn_rtb_word_t returned[$];
    psn_rtb_word_t expected[$];
    longint unsigned access_cycle;
    quiet_start();
    env.apb.expect_read(HREG_FUSE_TIMEOUT, FUSE_TIMEOUT_RESET, 32'hFFFF, "FUSE_TIMEOUT reset value");
    fuse_repair(records, 70);
    fuse_repair(records, 30);
    check_host_idle(SRC_PINS);

    // Repair nodes after the run
    env.apb.write(HREG_CTRL, SRC_APB, access_cycle);
    for (int node = 4; node < 6; node++) begin
      env.add_frame(words, psn_rtb_model::header(FRAME_READ, node, NREG_CTRL), 32'd0);
      env.add_frame(expected, psn_rtb_model::header(FRAME_READ, node, NREG_CTRL), 32'd0);
      env.add_frame(words, psn_rtb_model::header(FRAME_READ, node, NREG_STATUS), 32'd0);
      env.add_frame(expected, psn_rtb_model::header(FRAME_READ, node, NREG_STATUS), 32'd0);
      env.add_frame(words, psn_rtb_model::header(FRAME_READ, node, NREG_ADDR), 32'd0);
      env.add_frame(expected, psn_rtb_model::header(FRAME_READ, node, NREG_ADDR),
                    32'(node) | 32'h100);
    end
    env.apb_frames(words, returned);
    compare_returns("repair node registers", returned, expected);
  endtask

  function void compare_returns(string what, psn_rtb_word_t seen[$], psn_rtb_word_t expected[$]);
    psn_rtb_report::check_value(seen.size(), expected.size(), {what, ", returned words"});
    for (int i = 0; i < seen.size() && i < expected.size(); i++)
      psn_rtb_report::check(seen[i].sof == expected[i].sof && seen[i].data == expected[i].data,
                            $sformatf("%s, word %0d: expected sof %0d data 0x%08h, seen sof %0d data 0x%08h",
                                      what, i, expected[i].sof, expected[i].data, seen[i].sof,
                                      seen[i].data));
  endfunction

  // Readback after random analysis results; the chains keep them and the latches stay
  task automatic readback();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] none[$];
    quiet_start();
    fuse_repair(records, 50);
    env.set_results(40);
    env.repair(RUN_READBACK, none, 1'b0, -1, run);
    env.set_results(100);
    env.repair(RUN_READBACK, none, 1'b0, -1, run);
    check_host_idle(SRC_PINS);
  endtask

  // Soft repair from the readback buffer, and from a buffer with a bad CRC
  task automatic soft_repair();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    bit [31:0] none[$];
    quiet_start();

    // No image since reset
    env.apb.expect_read(HREG_RB_WINDOW, 32'd0, '1, "buffer word 0 after reset");
    env.repair(RUN_SOFT, none, 1'b0, -1, run);

    fuse_repair(records, 50);
    env.set_results(30);
    env.repair(RUN_READBACK, none, 1'b0, -1, run);
    env.repair(RUN_SOFT, none, 1'b0, -1, run);
    for (int r = 0; r < 2; r++)
      psn_rtb_report::check((env.model.latches[r] & env.length_mask(r)) ==
                            (env.model.results[r] & env.length_mask(r)),
                            "model: soft repair should load the analysis results");

    env.random_image(image, records, 50);
    image[$] ^= 32'h0000_0100;
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    env.repair(RUN_SOFT, none, 1'b0, -1, run);
    check_host_idle(SRC_PINS);
  endtask

  // Scan nodes in test mode and configured while the controller repairs
  task automatic scan_active();
    psn_rtb_record_t records[$];
    psn_rtb_word_t words[$];
    psn_rtb_word_t returned[$];
    psn_rtb_word_t expected[$];
    bit [31:0] slice[4];
    bit [31:0] mode[4];
    int unsigned n_ch[4] = '{8, 8, 1, 16};
    longint unsigned access_cycle;
    quiet_start();
    env.apb.write(HREG_CTRL, SRC_APB, access_cycle);

    env.add_frame(words, psn_rtb_model::header(FRAME_ENUM, 0, 0), 32'd0);
    env.add_frame(expected, psn_rtb_model::header(FRAME_ENUM, 0, 0), 32'(env.model.node_count));
    for (int j = 0; j < 4; j++) begin
      slice[j] = {3'd0, 5'd0, 3'd0, 5'($urandom_range(n_ch[j], 1)), 4'd0, 12'($urandom_range(15, 0))};
      mode[j] = {21'd0, 3'($urandom_range(7, 0)), 8'd0};
      env.add_frame(words, psn_rtb_model::header(FRAME_WRITE, j, NREG_SLICE), slice[j]);
      env.add_frame(words, psn_rtb_model::header(FRAME_WRITE, j, NREG_MODE), mode[j]);
      env.add_frame(words, psn_rtb_model::header(FRAME_WRITE, j, NREG_CTRL), 32'd3);
      env.add_frame(expected, psn_rtb_model::header(FRAME_WRITE, j, NREG_SLICE), slice[j]);
      env.add_frame(expected, psn_rtb_model::header(FRAME_WRITE, j, NREG_MODE), mode[j]);
      env.add_frame(expected, psn_rtb_model::header(FRAME_WRITE, j, NREG_CTRL), 32'd3);
    end
    env.apb_frames(words, returned);
    compare_returns("scan node configuration", returned, expected);
    env.step(20);
    psn_rtb_report::check(env.probe.test_mode == 4'hF, "scan nodes in test mode before the repair");

    fuse_repair(records, 50);
    for (int j = 0; j < 4; j++) begin
      psn_rtb_report::check_value(env.mon.scan_pulses[j], 0, $sformatf(
                                  "pulses of scan node %0d during the repair", j));
      psn_rtb_report::check_value(env.mon.scan_se_low[j], 0, $sformatf(
                                  "cycles with o_se low at scan node %0d during the repair", j));
    end
    psn_rtb_report::check(env.probe.test_mode == 4'hF, "scan nodes in test mode after the repair");
    check_host_idle(SRC_APB);

    words.delete();
    expected.delete();
    for (int j = 0; j < 4; j++) begin
      env.add_frame(words, psn_rtb_model::header(FRAME_READ, j, NREG_CTRL), 32'd0);
      env.add_frame(words, psn_rtb_model::header(FRAME_READ, j, NREG_SLICE), 32'd0);
      env.add_frame(words, psn_rtb_model::header(FRAME_READ, j, NREG_MODE), 32'd0);
      env.add_frame(words, psn_rtb_model::header(FRAME_READ, j, NREG_STATUS), 32'd0);
      env.add_frame(expected, psn_rtb_model::header(FRAME_READ, j, NREG_CTRL), 32'd3);
      env.add_frame(expected, psn_rtb_model::header(FRAME_READ, j, NREG_SLICE), slice[j]);
      env.add_frame(expected, psn_rtb_model::header(FRAME_READ, j, NREG_MODE), mode[j]);
      env.add_frame(expected, psn_rtb_model::header(FRAME_READ, j, NREG_STATUS), 32'd0);
    end
    env.apb_frames(words, returned);
    compare_returns("scan node registers after the repair", returned, expected);
  endtask

  // A corrupted image in each way, then a good one that clears o_repair_fail
  task automatic image_error(string name);
    psn_rtb_record_t records[$];
    psn_rtb_record_t parsed[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    int unsigned kinds = name == "err_range" ? 4 : 1;
    int unsigned wanted;
    quiet_start();

    for (int kind = 0; kind < kinds; kind++) begin
      do env.random_image(image, records, 70); while (records.size() < 2);
      case (name)
        "err_magic": begin
          image[0] ^= 32'd1 << $urandom_range(31, 0);
          wanted = RERR_MAGIC;
        end
        "err_count": begin
          image[1] = MAX_RECORDS + 1 + $urandom_range(200, 0);
          wanted = RERR_COUNT;
        end
        "err_crc": begin
          int unsigned word = $urandom_range(image.size() - 1, 2);
          image[word] ^= 32'd1 << $urandom_range(31, 0);
          wanted = RERR_CRC;
        end
        "err_order": begin
          int unsigned first = $urandom_range(records.size() - 2, 0);
          psn_rtb_record_t record = records[first];
          records[first] = records[first+1];
          records[first+1] = record;
          psn_rtb_model::build_image(records, image);
          wanted = RERR_ORDER;
        end
        "err_duplicate": begin
          int unsigned first = $urandom_range(records.size() - 1, 0);
          psn_rtb_record_t record = records[first];
          record.value = $urandom_range(15, 0);
          records.insert(first + 1, record);
          psn_rtb_model::build_image(records, image);
          wanted = RERR_DUPLICATE;
        end
        default: begin
          int unsigned index = $urandom_range(records.size() - 1, 0);
          int unsigned chain = records[index].chain;
          bit [31:0] head = {22'd0, 6'(records[index].memory), 4'(chain)};
          bit [31:0] value = records[index].value;
          if (kind == 0) head[3:0] = $urandom_range(15, env.model.chains);
          else if (kind == 1) head[9:4] = $urandom_range(63, env.model.memories[chain]);
          else if (kind == 2) head[31:10] = 22'd1 << $urandom_range(21, 0);
          else begin
            // A memory with a register narrower than 32 bits
            index = 0;
            while (env.model.reg_bits[records[index].chain][records[index].memory] == 32)
              index++;
            head = {22'd0, 6'(records[index].memory), 4'(records[index].chain)};
            value = records[index].value |
                (32'd1 << env.model.reg_bits[records[index].chain][records[index].memory]);
          end
          image[2+2*index] = head;
          image[3+2*index] = value;
          psn_rtb_model::seal(image);
          wanted = RERR_RANGE;
        end
      endcase
      if (env.model.check_image(image, parsed) != wanted)
        psn_rtb_report::setup_error($sformatf("%s image gives code %0d", name,
                                              env.model.check_image(image, parsed)));
      env.repair(RUN_FUSE, image, 1'b0, -1, run);
    end
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // A fuse word without acknowledge, then a good run
  task automatic err_timeout();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    int unsigned timeout = $urandom_range(64, 16);
    quiet_start();
    env.apb.expect_read(HREG_FUSE_TIMEOUT, FUSE_TIMEOUT_RESET, 32'hFFFF, "FUSE_TIMEOUT reset value");
    env.set_fuse_timeout(timeout);
    env.apb.expect_read(HREG_FUSE_TIMEOUT, timeout, 32'hFFFF, "FUSE_TIMEOUT");
    env.random_image(image, records, 50);
    env.repair(RUN_FUSE, image, 1'b0, $urandom_range(image.size() - 1, 0), run);
    env.fuse.timeout_word = -1;
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // Chip reset in the strap's repair load, then a node reset in a commanded one that loses
  // words in the ring
  task automatic reset_load();
    psn_rtb_record_t first[$];
    psn_rtb_record_t second[$];
    psn_rtb_prediction run;
    psn_rtb_node_reset_t none = '{-1, -1, 0, 1'b0, 1};
    psn_rtb_word_t admitted[$];
    bit [31:0] image[$];
    bit [31:0] image_second[$];
    bit [MAX_CELLS-1:0] cells;
    longint unsigned cut;

    env.set_ring(2);
    env.preset_chains();
    env.random_image(image, first, 70);
    env.fuse.load(image);
    env.fuse.timeout_word = -1;
    env.mon.clear();
    env.chip_reset(1'b1);
    env.after_reset();

    // Chip reset inside the load of chain 1
    cells = env.model.cells[1];
    run = new();
    env.model.predict_fuse(run, env.reset_end + env.max_latency + 1, image, -1, -1,
                           env.fuse_timeout, env.fuse.ack_latency, env.fuse.low_delay, 0, first);
    env.model.predict_repair(run, run.enum_cycle, first, none);
    cut = run.shifts[1][0].cycle + $urandom_range(run.shifts[1].size() - 1, 1);
    env.wait_until(cut);
    env.chip_reset(1'b1);
    psn_rtb_report::info($sformatf("chip reset from cycle %0d", cut));
    env.after_reset();
    env.step(10);

    // Everything up to the reset, nothing after it
    env.compare_fuse_reads(run);
    foreach (run.words[i]) if (run.words[i].cycle <= cut) admitted.push_back(run.words[i]);
    env.compare_words("ring up to the chip reset", env.mon.ring, admitted);
    env.compare_events(run, cut + 1);
    foreach (run.shifts[1][i])
      if (run.shifts[1][i].cycle <= cut)
        cells = {cells[MAX_CELLS-2:0], run.shifts[1][i].si} & env.length_mask(1);
    env.model.cells[1] = cells;
    env.check_chains("after the chip reset");

    // The strap starts the repair again after the reset
    env.mon.clear();
    env.fuse.reads.delete();
    env.repair(RUN_FUSE, image, 1'b1, -1, run);

    // Node 5 reset in its load long enough to lose a word: the CTRL READ never returns
    env.random_image(image_second, second, 70);
    env.node_reset = '{5, 1, 0, 1'b1, env.width + 4};
    env.repair(RUN_FUSE, image_second, 1'b0, -1, run);
    if (run.error_code != RERR_RETURN_LOST)
      psn_rtb_report::setup_error("the node reset should lose a return");

    // The host's own flush, then the same repair again
    env.wait_flush();
    env.repair(RUN_FUSE, image_second, 1'b0, -1, run);
  endtask

  // One repair node reset alone in its chain's LOAD without a word lost: its CTRL READ
  // shows the reset, and only the chains before it are loaded
  task automatic node_reset_load();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    int chain = $urandom_range(env.model.chains - 1, 0);
    quiet_start();
    env.random_image(image, records, 80);
    env.node_reset = '{env.model.node_of_chain[chain], chain, 0, 1'b0, $urandom_range(3, 1)};
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    if (run.error_code != RERR_NODE_RESET)
      psn_rtb_report::setup_error("the node reset should fail the run with code 14");

    // Latches against the image, apart from the model's own account
    for (int c = 0; c < int'(env.model.chains); c++) begin
      int port = env.model.repair_port(env.model.node_of_chain[c]);
      bit [MAX_CELLS-1:0] wanted = c < chain ? env.model.chain_image(c, records) : '0;
      psn_rtb_report::check((env.probe.latches[port] & env.length_mask(port)) == wanted, $sformatf(
                            "chain %0d latches after the node reset in chain %0d: expected 0x%0h, seen 0x%0h",
                            c, chain, wanted, env.probe.latches[port] & env.length_mask(port)));
    end

    // Nothing was lost, so the next run needs no flush
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // Any other node reset alone in a chain's LOAD: a scan node or an earlier chain's node
  // leaves the run as it is, and a later chain's node fails that chain's step with code 14
  task automatic node_reset_other();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    int chain = $urandom_range(env.model.chains - 1, 0);
    int node;
    quiet_start();
    fuse_repair(records, 50);
    do node = $urandom_range(env.model.node_count - 1, 0);
    while (node == int'(env.model.node_of_chain[chain]));
    env.random_image(image, records, 60);
    env.node_reset = '{node, chain, 0, 1'b0, $urandom_range(3, 1)};
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // A command written in the cycle of the automatic start is refused
  task automatic auto_command();
    bit [31:0] image[$];
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    env.set_ring(2);
    env.preset_chains();
    env.random_image(image, records, 60);
    env.fuse.load(image);
    env.fuse.timeout_word = -1;
    env.mon.clear();
    env.chip_reset(1'b1);
    env.after_reset();
    env.set_irq_enable(4'hC);
    env.refuse_bits = 3'($urandom_range(7, 1));
    env.repair(RUN_FUSE, image, 1'b1, -1, run);
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // A command written during the first flush after reset starts its run, so the strap's
  // automatic start at the end of the flush is refused
  task automatic auto_refused();
    bit [31:0] image[$];
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    env.set_ring(2);
    env.preset_chains();
    env.random_image(image, records, 60);
    env.fuse.load(image);
    env.fuse.timeout_word = -1;
    env.mon.clear();
    env.chip_reset(1'b1);
    env.after_reset();
    do env.random_image(image, records, 60); while (records.size() < 4);
    env.auto_refused = 1'b1;
    env.min_ack_latency = 12;
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // A command bit written while a run is active. The run's kind follows the seed, so that
  // three seeds cover the three kinds.
  task automatic refuse_command(int unsigned command);
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    int unsigned seed = 0;
    psn_rtb_run_e kind;
    void'($value$plusargs("SEED=%d", seed));
    kind = psn_rtb_run_e'((seed + command) % 3);
    quiet_start();
    fuse_repair(records, 50);
    env.set_results(40);
    env.set_irq_enable(4'hC);
    env.refuse_bits = 3'(1 << command);
    psn_rtb_report::info($sformatf("command bit %0d during a %s", command, kind.name()));
    if (kind == RUN_FUSE) env.random_image(image, records, 50);
    env.repair(kind, image, 1'b0, -1, run);

    // The next run clears the refusal
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // A command written two cycles before the run ends, the last cycle in which it is refused.
  // The run's kind follows the seed.
  task automatic refuse_last();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    int unsigned seed = 0;
    psn_rtb_run_e kind;
    void'($value$plusargs("SEED=%d", seed));
    kind = psn_rtb_run_e'(seed % 3);
    quiet_start();
    fuse_repair(records, 50);
    env.set_results(40);
    env.set_irq_enable(4'hC);
    env.refuse_bits = 3'($urandom_range(7, 1));
    env.refuse_last = 1'b1;
    psn_rtb_report::info($sformatf("command 0x%0h at the end of a %s", env.refuse_bits,
                                   kind.name()));
    if (kind == RUN_FUSE) env.random_image(image, records, 50);
    env.repair(kind, image, 1'b0, -1, run);
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // Several command bits in one write: the first starts its run and the others are refused
  task automatic command_bits();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    psn_rtb_run_e kind = psn_rtb_run_e'($urandom_range(1, 0));
    quiet_start();
    fuse_repair(records, 50);
    env.set_results(40);
    env.set_irq_enable(4'hC);
    if (kind == RUN_FUSE) begin
      env.command_extra = 3'($urandom_range(3, 1) << 1);
      env.random_image(image, records, 50);
    end else begin
      env.command_extra = 3'b100;
    end
    psn_rtb_report::info($sformatf("%s with command bits 0x%0h", kind.name(),
                                   env.command_extra | env.command_bit(kind)));
    env.repair(kind, image, 1'b0, -1, run);
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // A repair node reset in its chain's recirculating LOAD fails the readback with code 14 and
  // leaves the buffer as it was
  task automatic node_reset_readback();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] none[$];
    int chain = $urandom_range(env.model.chains - 1, 0);
    quiet_start();
    fuse_repair(records, 50);
    env.set_results(40);
    env.repair(RUN_READBACK, none, 1'b0, -1, run);
    env.set_results(30);
    env.node_reset = '{env.model.node_of_chain[chain], chain, 0, 1'b0, $urandom_range(3, 1)};
    env.repair(RUN_READBACK, none, 1'b0, -1, run);
    if (run.error_code != RERR_NODE_RESET)
      psn_rtb_report::setup_error("the node reset should fail the readback with code 14");
    env.repair(RUN_READBACK, none, 1'b0, -1, run);
    check_host_idle(SRC_PINS);
  endtask

  // A fuse acknowledge that does not fall in time, then a good run
  task automatic err_ack_stuck();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    quiet_start();
    env.set_fuse_timeout($urandom_range(64, 16));
    env.random_image(image, records, 50);
    env.stuck_word = $urandom_range(image.size() - 2, 0);
    psn_rtb_report::info($sformatf("acknowledge of fuse word %0d stays high", env.stuck_word));
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    if (run.error_code != RERR_FUSE_TIMEOUT)
      psn_rtb_report::setup_error("the held acknowledge should fail the run with code 7");
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // The acknowledge of an image's last word still high when the next run starts: the run
  // ends without it, and the next run's first request waits for it to fall. It falls in the
  // cycle before the first request is due, in the cycle it is due, and at random.
  task automatic ack_held_last();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    int unsigned release_after[3] = '{1, 2, $urandom_range(12, 0)};
    quiet_start();
    env.random_image(image, records, 50);
    env.stuck_word = image.size() - 1;
    env.stuck_cycles = 100_000;
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    foreach (release_after[i]) begin
      psn_rtb_report::check(env.fuse.vif.ack, "acknowledge of the last word held after the run");
      env.random_image(image, records, 50);
      if (i < 2) begin
        env.stuck_word = image.size() - 1;
        env.stuck_cycles = 100_000;
      end
      env.held_release = release_after[i];
      psn_rtb_report::info($sformatf("held acknowledge falls %0d cycles after the next command",
                                     env.held_release));
      env.repair(RUN_FUSE, image, 1'b0, -1, run);
    end
    check_host_idle(SRC_PINS);
  endtask

  // The next run's first request waits for a held acknowledge: one that falls in the last
  // allowed cycle, then one that falls a cycle too late and fails the run with code 7
  task automatic ack_held_timeout();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    int unsigned timeout = $urandom_range(64, 16);
    quiet_start();
    env.set_fuse_timeout(timeout);
    for (int step = 0; step < 3; step++) begin
      env.random_image(image, records, 50);
      if (step < 2) begin
        env.stuck_word = image.size() - 1;
        env.stuck_cycles = 100_000;
      end
      if (step > 0) env.held_release = timeout + 1 + step;
      env.repair(RUN_FUSE, image, 1'b0, -1, run);
      if (step == 2 && run.error_code != RERR_FUSE_TIMEOUT)
        psn_rtb_report::setup_error("the held acknowledge should fail the run with code 7");
      if (step < 2 && run.error_code != RERR_NONE)
        psn_rtb_report::setup_error("the held acknowledge should let the run pass");
    end
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // An acknowledge that rises in the last cycle of FUSE_TIMEOUT, then one that rises a cycle
  // later and is too late
  task automatic ack_rise_edge();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    int unsigned timeout = $urandom_range(64, 16);
    quiet_start();
    env.set_fuse_timeout(timeout);
    env.random_image(image, records, 50);
    env.rise_word = $urandom_range(image.size() - 1, 0);
    env.rise_latency = timeout;
    psn_rtb_report::info($sformatf("fuse word %0d acknowledged after %0d cycles", env.rise_word,
                                   timeout));
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    if (run.error_code != RERR_NONE)
      psn_rtb_report::setup_error("an acknowledge in the last allowed cycle should pass");

    env.random_image(image, records, 50);
    env.late_word = $urandom_range(image.size() - 1, 0);
    psn_rtb_report::info($sformatf("fuse word %0d acknowledged after %0d cycles", env.late_word,
                                   timeout + 1));
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    if (run.error_code != RERR_FUSE_TIMEOUT)
      psn_rtb_report::setup_error("a late acknowledge should fail the run with code 7");
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // An acknowledge that falls in the last cycle of FUSE_TIMEOUT after its request dropped,
  // then one that falls a cycle later
  task automatic ack_fall_edge();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    int unsigned timeout = $urandom_range(64, 16);
    quiet_start();
    env.set_fuse_timeout(timeout);
    env.random_image(image, records, 50);
    env.fall_word = $urandom_range(image.size() - 2, 0);
    env.fall_delay = timeout + 1;
    psn_rtb_report::info($sformatf("acknowledge of fuse word %0d falls %0d cycles after its request",
                                   env.fall_word, timeout));
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    if (run.error_code != RERR_NONE)
      psn_rtb_report::setup_error("an acknowledge falling in the last allowed cycle should pass");

    env.random_image(image, records, 50);
    env.stuck_word = $urandom_range(image.size() - 2, 0);
    env.stuck_cycles = timeout + 2;
    psn_rtb_report::info($sformatf("acknowledge of fuse word %0d falls %0d cycles after its request",
                                   env.stuck_word, timeout + 1));
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    if (run.error_code != RERR_FUSE_TIMEOUT)
      psn_rtb_report::setup_error("a late fall should fail the run with code 7");
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // A fuse run that times out after reset leaves the words it read, and the later words read
  // 0 as before; a soft repair then checks that image
  task automatic fuse_fail_buffer();
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    bit [31:0] none[$];
    int unsigned word;
    quiet_start();
    env.set_fuse_timeout($urandom_range(64, 16));
    do env.random_image(image, records, 50); while (records.size() == 0);
    word = $urandom_range(image.size() - 2, 1);
    env.repair(RUN_FUSE, image, 1'b0, word, run);
    env.fuse.timeout_word = -1;
    for (int i = word; i < image.size() + 2; i++)
      env.apb.expect_read(HREG_RB_WINDOW + 12'(4 * i), 32'd0, '1, $sformatf(
                          "buffer word %0d, never written, after a fuse timeout on word %0d", i,
                          word));
    env.repair(RUN_SOFT, none, 1'b0, -1, run);
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // A node reset alone around the ENUM or an identity READ. The seed picks the case: the
  // frame's words lost (code 13), a quiet reset of a repair node (code 8, or code 14 once its
  // own READ has passed), or a quiet reset of a scan node, which changes nothing.
  task automatic node_reset_identify(bit enum_frame);
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    int unsigned seed = 0;
    int unsigned node;
    bit lost;
    string where;
    void'($value$plusargs("SEED=%d", seed));
    quiet_start();
    lost = seed % 3 == 0;
    if (lost) node = $urandom_range(env.model.node_count - 1, 0);
    else if (seed % 3 == 1) node = env.model.node_of_chain[$urandom_range(env.model.chains - 1, 0)];
    else node = $urandom_range(3, 0);
    env.random_image(image, records, 60);
    env.node_reset = '{node, -1, 0, lost, lost ? 1 : $urandom_range(3, 1)};
    env.node_reset_frame = enum_frame ? 0 : $urandom_range(env.model.chains, 1);
    where = lost ? "on" : "after";
    psn_rtb_report::info($sformatf("node %0d reset %s frame %0d of the identity step", node,
                                   where, env.node_reset_frame));
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    if (lost && run.error_code != RERR_RETURN_LOST)
      psn_rtb_report::setup_error("the node reset should lose a return");
    if (!lost && node < 4 && run.error_code != RERR_NONE)
      psn_rtb_report::setup_error("a quiet scan node reset should let the run pass");
    if (!lost && node >= 4 && run.error_code != RERR_MISSING_NODE &&
        run.error_code != RERR_NODE_RESET)
      psn_rtb_report::setup_error("a quiet repair node reset should fail the run");
    if (lost) env.wait_flush();

    // The next run enumerates again
    fuse_repair(records, 50);
    check_host_idle(SRC_PINS);
  endtask

  // Power-on repair, then a readback of random analysis results and a soft repair from it
  task automatic poweron_readback_soft();
    bit [31:0] image[$];
    bit [31:0] none[$];
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    env.set_ring(2);
    env.preset_chains();
    env.random_image(image, records, $urandom_range(100, 0));
    env.fuse.load(image);
    env.fuse.timeout_word = -1;
    env.mon.clear();
    env.chip_reset(1'b1);
    env.after_reset();
    env.repair(RUN_FUSE, image, 1'b1, -1, run);
    env.set_results($urandom_range(90, 0));
    env.repair(RUN_READBACK, none, 1'b0, -1, run);
    env.repair(RUN_SOFT, none, 1'b0, -1, run);
    for (int r = 0; r < 2; r++)
      psn_rtb_report::check((env.probe.latches[r] & env.length_mask(r)) ==
                            (env.model.results[r] & env.length_mask(r)), $sformatf(
                            "repair latches of node %0d after the soft repair should hold the analysis results",
                            4 + r));
    check_host_idle(SRC_PINS);
  endtask

  // A LOAD from the tester pins, not paced, to repair node 4
  task automatic unpaced();
    psn_rtb_record_t records[$];
    psn_rtb_word_t words[$];
    psn_rtb_word_t closing[$];
    psn_rtb_word_t expected[$];
    psn_rtb_word_t admitted[$];
    psn_rtb_shift_t shifts[$];
    longint unsigned cycles[$];
    longint unsigned closing_cycles[$];
    bit [MAX_CELLS-1:0] cells;
    int unsigned length = env.probe.chain_length[0];
    int unsigned width = env.width;
    int unsigned first_payload;
    int unsigned payload;
    bit [MAX_CELLS-1:0] bits;
    bit [63:0] load;
    bit [31:0] parts[$];
    longint unsigned arrival;
    quiet_start();
    length = env.probe.chain_length[0];
    if (env.repair_en) fuse_repair(records, 70);
    env.mon.clear();

    env.add_frame(words, psn_rtb_model::header(FRAME_ENUM, 0, 0), 32'd0);
    env.add_frame(words, psn_rtb_model::header(FRAME_WRITE, 4, NREG_CTRL), 32'd3);
    load = psn_rtb_model::load_header(4, 1'b1, 1'b0, 1, length);
    env.model.split(load, 64, parts);
    foreach (parts[i]) words.push_back('{0, i == 0, parts[i]});
    first_payload = words.size();
    for (int i = 0; i < MAX_CELLS; i += 32) bits[i+:32] = $urandom;
    payload = (length + width - 1) / width;
    for (int n = 0; n < payload; n++) words.push_back('{0, 1'b0, env.model.payload_word(bits, length, n)});
    env.add_frame(words, psn_rtb_model::header(FRAME_READ, 4, NREG_STATUS), 32'd0);
    env.add_frame(words, psn_rtb_model::header(FRAME_READ, 5, NREG_STATUS), 32'd0);
    env.add_frame(closing, psn_rtb_model::header(FRAME_WRITE, 4, NREG_CTRL), 32'd0);
    env.pins.send(words, cycles);
    env.step(2 * width + 8);
    env.pins.send(closing, closing_cycles);
    env.step(env.model.latency + 20);

    // Returns at the pins and admissions on the ring
    foreach (closing[i]) begin
      words.push_back(closing[i]);
      cycles.push_back(closing_cycles[i]);
    end
    foreach (words[i]) begin
      psn_rtb_word_t word = words[i];
      word.cycle = cycles[i] + 2;
      admitted.push_back(word);
      word.cycle = cycles[i] + 3 + env.model.latency;
      expected.push_back(word);
    end
    expected[width == 16 ? 2 : 1].data = env.model.node_count;
    expected[width == 16 ? first_payload + payload + 2 : first_payload + payload + 1].data = 32'h80;
    expected[width == 16 ? first_payload + payload + 6 : first_payload + payload + 3].data = 32'h0;
    env.compare_words("ring from the pins", env.mon.ring, admitted);
    env.compare_words("pin returns", env.mon.tp_out, expected);

    // Only the first payload word shifts, and nothing updates
    arrival = cycles[first_payload] + 2 + 2 * 4;
    cells = env.model.cells[0];
    for (int i = 0; i < width && i < length; i++) begin
      shifts.push_back('{arrival + 1 + i, bits[length-1-i]});
      cells = {cells[MAX_CELLS-2:0], bits[length-1-i]};
    end
    env.model.cells[0] = cells & env.length_mask(0);
    env.compare_shifts("repair node 4", env.mon.shifts[0], shifts);
    psn_rtb_report::check(env.mon.shifts[1].size() == 0, "repair node 5 shifted");
    for (int r = 0; r < 2; r++) begin
      psn_rtb_report::check(env.mon.updates[r].size() == 0, $sformatf(
                            "repair node %0d updated after an overrun", 4 + r));
      psn_rtb_report::check(env.mon.captures[r].size() == 0, $sformatf(
                            "repair node %0d captured", 4 + r));
    end
    env.check_chains("after the unpaced load");
    env.apb.expect_read(HREG_ERR, 32'd0, 32'hFF, "host ERR");
  endtask

  // Without the controller every command fails with code 11 and the strap does nothing
  task automatic norepair();
    psn_rtb_record_t records[$];
    bit [31:0] image[$];
    longint unsigned access_cycle;
    env.set_ring(2);
    env.preset_chains();
    env.random_image(image, records, 50);
    env.fuse.load(image);
    env.mon.clear();
    env.chip_reset(1'b1);
    env.after_reset();
    env.step(env.max_latency + 300);
    psn_rtb_report::check_value(env.fuse.reads.size(), 0, "fuse reads with the strap high");
    psn_rtb_report::check_value(env.mon.ring.size(), 0, "ring words with the strap high");
    env.expect_status(REPAIR_IDLE, RERR_NONE, 0);

    for (int command = 0; command < 3; command++) begin
      env.clear_irq();
      env.step(2);
      env.mon.clear();
      env.apb.write(HREG_REPAIR_CMD, 32'd1 << command, access_cycle);
      env.step(30);
      env.expect_status(REPAIR_FAILED, RERR_NOT_BUILT);
      env.apb.expect_read(HREG_IRQ_STATUS, 32'h8, 32'hC, "IRQ_STATUS after a refused command");
      psn_rtb_report::check(env.probe.repair_fail && env.probe.irq, "o_repair_fail and o_irq high");
      if (env.mon.irq_rise.size() > 0)
        psn_rtb_report::info($sformatf("o_irq rose %0d cycles after the command",
                                       env.mon.irq_rise[0] - access_cycle));
      psn_rtb_report::check(env.mon.irq_rise.size() == 1 && env.mon.irq_rise[0] > access_cycle &&
                            env.mon.irq_rise[0] <= access_cycle + 8,
                            $sformatf("o_irq should rise once within 8 cycles of the command in cycle %0d",
                                      access_cycle));
      psn_rtb_report::check_value(env.mon.ring.size(), 0, "ring words after a refused command");
      psn_rtb_report::check_value(env.fuse.reads.size(), 0, "fuse reads after a refused command");
    end
    env.check_chains("after the refused commands");
  endtask

  // Map nodes that the ring does not hold as repair nodes
  task automatic node_error(int unsigned shape, int unsigned code);
    psn_rtb_record_t records[$];
    psn_rtb_prediction run;
    bit [31:0] image[$];
    quiet_start(shape);
    env.random_image(image, records, 50);
    env.repair(RUN_FUSE, image, 1'b0, -1, run);
    if (run == null || run.error_code != code)
      psn_rtb_report::setup_error($sformatf("ring shape %0d should fail with code %0d", shape, code));
  endtask

  // A readback of more than 126 nonzero registers leaves the buffer as it was
  task automatic rb_overflow();
    psn_rtb_prediction run;
    bit [31:0] none[$];
    quiet_start(2);
    env.set_results(50);
    env.repair(RUN_READBACK, none, 1'b0, -1, run);
    env.set_results(0);
    env.repair(RUN_READBACK, none, 1'b0, -1, run);
    if (run == null || run.error_code != RERR_RB_OVERFLOW)
      psn_rtb_report::setup_error("the second readback should overflow");
  endtask

endclass

// Unit test of hrx_seq: model vectors, then directed sequences
module hrx_seq_tb;
  import hrx_pkg::*;
  import hrx_unit_pkg::*;

  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int RESET_CYCLES = 3;
  localparam int RANDOM_CYCLES = 40_000;

  `include "dv/unit/common/hrx_unit_harness.svh"

  logic sigdet_async;
  logic adc_valid;
  hrx_cfg_t csr_lane_cfg;
  hrx_side_t tiadc_seq_side_s1;
  logic [7:0] lvl_seq_errors_s5;
  logic lvl_seq_valid_s5;
  hrx_level_count_t lvl_seq_levels_s5;
  logic lvl_seq_spacing_ok;
  logic [7:0] lvl_seq_near_s5;
  logic lf_seq_eye_hold_s7;
  hrx_seq_ctrl_t seq_lane_ctrl;
  logic seq_lane_reload;
  hrx_seq_status_t seq_csr_status;

  hrx_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .sigdet_async(sigdet_async),
      .adc_valid(adc_valid),
      .csr_lane_cfg(csr_lane_cfg),
      .tiadc_seq_side_s1(tiadc_seq_side_s1),
      .lvl_seq_errors_s5(lvl_seq_errors_s5),
      .lvl_seq_valid_s5(lvl_seq_valid_s5),
      .lvl_seq_levels_s5(lvl_seq_levels_s5),
      .lvl_seq_spacing_ok(lvl_seq_spacing_ok),
      .lvl_seq_near_s5(lvl_seq_near_s5),
      .lf_seq_eye_hold_s7(lf_seq_eye_hold_s7),
      .seq_lane_ctrl(seq_lane_ctrl),
      .seq_lane_reload(seq_lane_reload),
      .seq_csr_status(seq_csr_status)
  );

  int cycle;

  // A loss of lock, a loss of signal or a timeout seen by expect_cycle marks
  // the climb that follows, which must reload in FREQ until PHASE
  bit fall_climb;

  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("FAIL %s cycle %0d: %s", test_name, cycle, what);
      end
    end
  endtask

  // Inputs are driven and outputs read at the falling edge, so a line of a
  // vector file is one whole cycle between two rising edges.
  task automatic next_cycle();
    tick();
    cycle++;
  endtask

  task automatic drive_reset_values();
    sigdet_async = 1'b0;
    adc_valid = 1'b0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    tiadc_seq_side_s1 = '0;
    lvl_seq_errors_s5 = '0;
    lvl_seq_valid_s5 = 1'b0;
    lvl_seq_levels_s5 = {HRX_LEVELS{8'd4}};
    lvl_seq_spacing_ok = 1'b1;
    lvl_seq_near_s5 = '0;
    lf_seq_eye_hold_s7 = 1'b0;
    cycle = 0;
    fall_climb = 1'b0;
  endtask

  // Model vectors, ports by column name
  class seq_replay extends hrx_replay;
    virtual function int port_width(input string name);
      case (name)
        "sigdet_async": return 1;
        "adc_valid": return 1;
        "csr_lane_cfg": return $bits(hrx_cfg_t);
        "tiadc_seq_side_s1": return $bits(hrx_side_t);
        "lvl_seq_errors_s5": return $bits(lvl_seq_errors_s5);
        "lvl_seq_valid_s5": return 1;
        "lvl_seq_levels_s5": return $bits(hrx_level_count_t);
        "lvl_seq_spacing_ok": return 1;
        "lvl_seq_near_s5": return 8;
        "lf_seq_eye_hold_s7": return 1;
        "seq_lane_ctrl": return $bits(hrx_seq_ctrl_t);
        "seq_lane_reload": return 1;
        "seq_csr_status": return $bits(hrx_seq_status_t);
        default: return -1;
      endcase
    endfunction

    virtual function bit port_is_output(input string name);
      return name == "seq_lane_ctrl" || name == "seq_lane_reload" || name == "seq_csr_status";
    endfunction

    virtual task drive_port(input string name, input hrx_replay_word_t value);
      case (name)
        "sigdet_async": sigdet_async = value[0];
        "adc_valid": adc_valid = value[0];
        "csr_lane_cfg": csr_lane_cfg = value[$bits(hrx_cfg_t)-1:0];
        "tiadc_seq_side_s1": tiadc_seq_side_s1 = value[$bits(hrx_side_t)-1:0];
        "lvl_seq_errors_s5": lvl_seq_errors_s5 = value[7:0];
        "lvl_seq_valid_s5": lvl_seq_valid_s5 = value[0];
        "lvl_seq_levels_s5": lvl_seq_levels_s5 = value[$bits(hrx_level_count_t)-1:0];
        "lvl_seq_spacing_ok": lvl_seq_spacing_ok = value[0];
        "lvl_seq_near_s5": lvl_seq_near_s5 = value[7:0];
        "lf_seq_eye_hold_s7": lf_seq_eye_hold_s7 = value[0];
        default: ;
      endcase
    endtask

    virtual function hrx_replay_word_t sample_port(input string name);
      case (name)
        "seq_lane_ctrl": return hrx_replay_word_t'(seq_lane_ctrl);
        "seq_lane_reload": return hrx_replay_word_t'(seq_lane_reload);
        "seq_csr_status": return hrx_replay_word_t'(seq_csr_status);
        default: return '0;
      endcase
    endfunction

    virtual task start_file();
      reset_dut();
    endtask

    virtual task advance_cycle();
      next_cycle();
    endtask
  endclass

  task automatic replay_all(input string dir);
    seq_replay replay;
    test_name = "vectors";
    replay = new();
    replay.run_all(dir, "*.vec");
    passed += replay.passed;
    failed += replay.failed;
    check(replay.files > 0, {"no vector files in ", dir});
  endtask

  // Directed sequences. The expected states, controls and events come from
  // the unit document: its control table, transition rules and timers.
  localparam logic [4:0] EV_NONE = 5'b00000;
  localparam logic [4:0] EV_LOCK = 5'b10000;
  localparam logic [4:0] EV_LOL = 5'b01000;
  localparam logic [4:0] EV_LOS = 5'b00100;
  localparam logic [4:0] EV_TIMEOUT = 5'b00010;
  localparam logic [4:0] EV_EYE_DONE = 5'b00001;

  function automatic hrx_seq_ctrl_t table_row(input hrx_seq_state_e state, input logic burst);
    //                        gear            hold   fhold  fclear tiadc  lvl    ffe    tgt    det    lock   eye    coarse
    unique case (state)
      HRX_SEQ_FREQ:
      return '{HRX_GEAR_FREQ, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
      HRX_SEQ_PHASE:
      return '{HRX_GEAR_PHASE, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
      HRX_SEQ_ADAPT_LVL:
      return '{HRX_GEAR_PHASE, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
      HRX_SEQ_ADAPT_FFE:
      return '{HRX_GEAR_PHASE, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1};
      HRX_SEQ_ADAPT_TGT:
      return '{HRX_GEAR_PHASE, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1};
      HRX_SEQ_DETECT:
      return '{HRX_GEAR_TRACK, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0};
      HRX_SEQ_LOCKED:
      return '{HRX_GEAR_TRACK, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0};
      HRX_SEQ_EYE:
      return '{HRX_GEAR_TRACK, burst, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, burst, 1'b0};
      HRX_SEQ_TIMEOUT:
      return '{HRX_GEAR_FREQ, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
      default: return '{HRX_GEAR_FREQ, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
    endcase
  endfunction

  task automatic expect_cycle(input hrx_seq_state_e state, input logic burst,
                              input logic [4:0] events);
    hrx_seq_ctrl_t row;
    logic [4:0] seen_events;
    row = table_row(state, burst);
    seen_events = {
      seq_csr_status.lock_event,
      seq_csr_status.lol_event,
      seq_csr_status.los_event,
      seq_csr_status.timeout_event,
      seq_csr_status.eye_done_event
    };
    check(seq_csr_status.seq_state == state, $sformatf(
          "state %s expected %s", seq_csr_status.seq_state.name(), state.name()));
    check(seq_lane_ctrl == row, $sformatf("controls %h expected %h", seq_lane_ctrl, row));
    check(seq_csr_status.lock == row.lock && seq_csr_status.eye_active == row.eye_active,
          "status lock or eye_active");
    check(seen_events == events, $sformatf("events %b expected %b", seen_events, events));
    if ((events & (EV_LOL | EV_LOS | EV_TIMEOUT)) != EV_NONE) fall_climb = 1'b1;
    if (state == HRX_SEQ_PHASE) fall_climb = 1'b0;
    check(seq_lane_reload == (state == HRX_SEQ_FREQ && fall_climb), $sformatf(
          "reload %b in %s after %s", seq_lane_reload, state.name(), fall_climb ? "a fall" :
          "no fall"));
  endtask

  // Check n cycles of one state, with events only in the first
  task automatic expect_run(input hrx_seq_state_e state, input int cycles,
                            input logic [4:0] first_events);
    for (int i = 0; i < cycles; i++) begin
      expect_cycle(state, 1'b0, (i == 0) ? first_events : EV_NONE);
      next_cycle();
    end
  endtask

  // The climb with clean signal and no errors, from the first FREQ cycle
  task automatic expect_clean_climb(input int freq_cycles);
    expect_run(HRX_SEQ_FREQ, freq_cycles, EV_NONE);
    expect_run(HRX_SEQ_PHASE, 2, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_LVL, 1, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_FFE, 1, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_TGT, 1, EV_NONE);
    expect_run(HRX_SEQ_DETECT, 4, EV_NONE);
  endtask

  function automatic hrx_cfg_t small_cfg();
    hrx_cfg_t cfg;
    cfg = HRX_CFG_DEFAULT;
    cfg.seq.sd_debounce = 16'd2;
    cfg.seq.t_freq = 20'd2;
    cfg.seq.t_phase = 20'd2;
    cfg.seq.t_adapt = 20'd1;
    cfg.seq.watchdog = 24'd60;
    cfg.seq.lock_window = 4'd1;
    cfg.seq.lock_good = 4'd2;
    cfg.seq.lock_fail = 4'd2;
    cfg.seq.lock_limit = 16'd3;
    cfg.mon.burst = 8'd2;
    cfg.mon.dwell = 16'd3;
    return cfg;
  endfunction

  // A commit seen at s1 in the current cycle
  task automatic commit(input hrx_cfg_t cfg);
    csr_lane_cfg = cfg;
    tiadc_seq_side_s1.epoch = !tiadc_seq_side_s1.epoch;
  endtask

  task automatic wait_until(input int target);
    while (cycle < target) next_cycle();
  endtask

  // Climb, eye scan, loss of lock, DETECT timeout, relock, loss of signal,
  // restarts and an eye scan ended by a commit
  task automatic test_climb();
    hrx_cfg_t cfg;
    logic scan_bursts[10] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0};
    test_name = "climb";
    reset_dut();
    cfg = small_cfg();
    commit(cfg);
    sigdet_async = 1'b1;
    adc_valid = 1'b1;
    lvl_seq_valid_s5 = 1'b1;

    // Synchronizer in cycles 0 and 1, debounce present in cycle 3
    expect_run(HRX_SEQ_RESET, 1, EV_NONE);
    expect_run(HRX_SEQ_WAIT_SD, 3, EV_NONE);
    check(cycle == 4 && seq_csr_status.sigdet, "sigdet status in cycle 4");
    expect_clean_climb(2);
    check(cycle == 15, "lock in cycle 15");
    expect_run(HRX_SEQ_LOCKED, 11, EV_LOCK);

    // Eye scan requested by a load in cycle 26
    cfg.mon.eye_en = 1'b1;
    commit(cfg);
    // Three gaps, burst, burst, gap, gap, burst, gap, gap
    expect_run(HRX_SEQ_LOCKED, 2, EV_NONE);
    foreach (scan_bursts[i]) begin
      expect_cycle(HRX_SEQ_EYE, scan_bursts[i], EV_NONE);
      next_cycle();
    end
    check(cycle == 38, "scan over in cycle 38");
    expect_run(HRX_SEQ_LOCKED, 4, EV_EYE_DONE);

    // Two bad windows from cycle 42 lose lock
    lvl_seq_errors_s5 = 8'd10;
    expect_run(HRX_SEQ_LOCKED, 4, EV_NONE);
    check(cycle == 46, "loss of lock in cycle 46");
    expect_run(HRX_SEQ_FREQ, 2, EV_LOL);
    expect_run(HRX_SEQ_PHASE, 2, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_LVL, 1, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_FFE, 1, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_TGT, 1, EV_NONE);

    // Every window stays bad, so DETECT runs out of its 16 windows
    expect_run(HRX_SEQ_DETECT, 32, EV_NONE);
    check(cycle == 85, "DETECT timeout in cycle 85");
    lvl_seq_errors_s5 = 8'd0;
    expect_cycle(HRX_SEQ_TIMEOUT, 1'b0, EV_TIMEOUT);
    check(seq_csr_status.timeout, "timeout flag set");
    next_cycle();
    expect_run(HRX_SEQ_WAIT_SD, 1, EV_NONE);
    check(seq_csr_status.timeout, "timeout flag sticky");
    expect_clean_climb(2);
    check(cycle == 98, "relock in cycle 98");
    expect_cycle(HRX_SEQ_LOCKED, 1'b0, EV_LOCK);
    check(!seq_csr_status.timeout, "timeout flag cleared by lock");
    next_cycle();
    expect_run(HRX_SEQ_LOCKED, 2, EV_NONE);

    // One invalid block in cycle 101
    adc_valid = 1'b0;
    expect_run(HRX_SEQ_LOCKED, 1, EV_NONE);
    adc_valid = 1'b1;
    expect_cycle(HRX_SEQ_WAIT_SD, 1'b0, EV_LOS);
    check(!seq_csr_status.sigdet, "sigdet status low after the drop");
    next_cycle();
    expect_run(HRX_SEQ_WAIT_SD, 1, EV_NONE);
    check(cycle == 104 && seq_csr_status.sigdet, "sigdet status back in cycle 104");

    // Restart during the climb in cycle 106, then in LOCKED in cycle 121
    expect_run(HRX_SEQ_FREQ, 2, EV_NONE);
    cfg.lane.mode = HRX_MODE_PAM4_26G;
    commit(cfg);
    expect_run(HRX_SEQ_PHASE, 1, EV_NONE);
    expect_clean_climb(2);
    check(cycle == 118, "relock after restart in cycle 118");
    expect_run(HRX_SEQ_LOCKED, 3, EV_LOCK);
    cfg.ffe.main_pos = 5'd6;
    commit(cfg);
    expect_run(HRX_SEQ_LOCKED, 1, EV_NONE);
    expect_clean_climb(2);
    expect_run(HRX_SEQ_LOCKED, 3, EV_LOCK);

    // A commit that keeps mode and position changes nothing, a load of
    // eye_en 1 over 0 starts a scan and a load of 0 ends it early
    check(cycle == 136, "cycle 136");
    cfg.mon.eye_en = 1'b0;
    cfg.seq.lock_limit = 16'd5;
    commit(cfg);
    expect_run(HRX_SEQ_LOCKED, 2, EV_NONE);
    cfg.mon.eye_en = 1'b1;
    commit(cfg);
    expect_run(HRX_SEQ_LOCKED, 2, EV_NONE);
    expect_cycle(HRX_SEQ_EYE, 1'b0, EV_NONE);
    next_cycle();
    cfg.mon.eye_en = 1'b0;
    commit(cfg);
    expect_cycle(HRX_SEQ_EYE, 1'b0, EV_NONE);
    next_cycle();
    expect_run(HRX_SEQ_LOCKED, 20, EV_NONE);
  endtask

  // Scan under a loop hold from hrx_lf and a load in the leading gap. The
  // commit in cycle 20 starts the scan in cycle 22, the load in cycle 23
  // keeps the first burst until cycle 28, and the hold in cycles 30 to 34
  // stretches the next gap to six cycles.
  task automatic test_eye_hold();
    hrx_cfg_t cfg;
    logic scan_bursts[17] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0,
                              1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0};
    test_name = "eye_hold";
    reset_dut();
    cfg = small_cfg();
    commit(cfg);
    sigdet_async = 1'b1;
    adc_valid = 1'b1;
    lvl_seq_valid_s5 = 1'b1;
    wait_until(20);
    check(seq_csr_status.seq_state == HRX_SEQ_LOCKED, "locked by cycle 20");
    cfg.mon.eye_en = 1'b1;
    commit(cfg);
    expect_run(HRX_SEQ_LOCKED, 2, EV_NONE);
    foreach (scan_bursts[i]) begin
      if (cycle == 23) begin
        cfg.seq.lock_limit = 16'd5;
        commit(cfg);
      end
      lf_seq_eye_hold_s7 = cycle >= 30 && cycle <= 34;
      expect_cycle(HRX_SEQ_EYE, scan_bursts[i], EV_NONE);
      next_cycle();
    end
    lf_seq_eye_hold_s7 = 1'b0;
    check(cycle == 39, "scan over in cycle 39");
    expect_run(HRX_SEQ_LOCKED, 4, EV_EYE_DONE);
  endtask

  // A request made during the climb waits for lock and then starts the scan
  // long after its load, so only the leading gap's own three cycles hold the
  // first burst back. The commit in cycle 5 leaves the climb as it was, and
  // the scan runs from cycle 16 as the one of test_climb does from cycle 28.
  task automatic test_eye_at_lock();
    hrx_cfg_t cfg;
    logic scan_bursts[10] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0};
    test_name = "eye_at_lock";
    reset_dut();
    cfg = small_cfg();
    commit(cfg);
    sigdet_async = 1'b1;
    adc_valid = 1'b1;
    lvl_seq_valid_s5 = 1'b1;
    expect_run(HRX_SEQ_RESET, 1, EV_NONE);
    expect_run(HRX_SEQ_WAIT_SD, 3, EV_NONE);
    expect_run(HRX_SEQ_FREQ, 1, EV_NONE);
    cfg.mon.eye_en = 1'b1;
    commit(cfg);
    expect_run(HRX_SEQ_FREQ, 1, EV_NONE);
    expect_run(HRX_SEQ_PHASE, 2, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_LVL, 1, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_FFE, 1, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_TGT, 1, EV_NONE);
    expect_run(HRX_SEQ_DETECT, 4, EV_NONE);
    check(cycle == 15, "lock in cycle 15");
    expect_run(HRX_SEQ_LOCKED, 1, EV_LOCK);
    foreach (scan_bursts[i]) begin
      expect_cycle(HRX_SEQ_EYE, scan_bursts[i], EV_NONE);
      next_cycle();
    end
    check(cycle == 26, "scan over in cycle 26");
    expect_run(HRX_SEQ_LOCKED, 4, EV_EYE_DONE);
  endtask

  // The same scan with a load in cycle 18, the last cycle of the leading gap,
  // more than four cycles after the load in cycle 5. The gap must not end in
  // a load cycle, and the first burst waits for cycle 23.
  task automatic test_eye_lead_load();
    hrx_cfg_t cfg;
    logic scan_bursts[14] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0,
                              1'b1, 1'b0, 1'b0};
    test_name = "eye_lead_load";
    reset_dut();
    cfg = small_cfg();
    commit(cfg);
    sigdet_async = 1'b1;
    adc_valid = 1'b1;
    lvl_seq_valid_s5 = 1'b1;
    wait_until(5);
    cfg.mon.eye_en = 1'b1;
    commit(cfg);
    wait_until(15);
    expect_run(HRX_SEQ_LOCKED, 1, EV_LOCK);
    foreach (scan_bursts[i]) begin
      if (cycle == 18) begin
        cfg.seq.lock_limit = 16'd5;
        commit(cfg);
      end
      expect_cycle(HRX_SEQ_EYE, scan_bursts[i], EV_NONE);
      next_cycle();
    end
    check(cycle == 30, "scan over in cycle 30");
    expect_run(HRX_SEQ_LOCKED, 4, EV_EYE_DONE);
  endtask

  // Signal detect that drops every 12 cycles: the climb never completes
  // and the watchdog, started at the end of cycle 3, times out in cycle 64.
  task automatic test_flapping();
    hrx_cfg_t cfg;
    int los_events;
    int first_freq;
    test_name = "flapping";
    reset_dut();
    cfg = small_cfg();
    commit(cfg);
    sigdet_async = 1'b1;
    lvl_seq_valid_s5 = 1'b1;
    los_events = 0;
    first_freq = -1;
    while (cycle < 140) begin
      adc_valid = (cycle % 12) != 11;
      if (seq_csr_status.seq_state == HRX_SEQ_FREQ && first_freq < 0) first_freq = cycle;
      if (seq_csr_status.los_event) los_events++;
      check(seq_csr_status.seq_state != HRX_SEQ_LOCKED, "no lock while flapping");
      if (cycle == 64 || cycle == 126) begin
        expect_cycle(HRX_SEQ_TIMEOUT, 1'b0, EV_TIMEOUT);
      end else begin
        check(seq_csr_status.seq_state != HRX_SEQ_TIMEOUT, "timeout only at the bound");
      end
      if (cycle == 65) check(seq_csr_status.seq_state == HRX_SEQ_WAIT_SD, "retry from WAIT_SD");
      if (cycle == 66) check(seq_csr_status.seq_state == HRX_SEQ_FREQ, "watchdog restart");
      next_cycle();
    end
    check(first_freq == 4, "first FREQ in cycle 4");
    check(los_events == 11, $sformatf("%0d loss-of-signal events, expected 11", los_events));
  endtask

  // Restarting commits every 8 cycles keep the climb from finishing, but
  // never restart the watchdog.
  task automatic test_restart_flood();
    hrx_cfg_t cfg;
    test_name = "restart_flood";
    reset_dut();
    cfg = small_cfg();
    commit(cfg);
    sigdet_async = 1'b1;
    adc_valid = 1'b1;
    lvl_seq_valid_s5 = 1'b1;
    while (cycle < 64) begin
      if (cycle > 0 && cycle % 8 == 0) begin
        cfg.lane.mode = (cfg.lane.mode == HRX_MODE_PAM4_53G) ? HRX_MODE_NRZ_26G : HRX_MODE_PAM4_53G;
        commit(cfg);
      end
      check(!seq_csr_status.lock && seq_csr_status.seq_state != HRX_SEQ_TIMEOUT,
            "no lock and no timeout before the bound");
      if (cycle >= 9 && cycle % 8 == 1) begin
        check(seq_csr_status.seq_state == HRX_SEQ_FREQ, "restart lands in FREQ");
      end
      next_cycle();
    end
    expect_cycle(HRX_SEQ_TIMEOUT, 1'b0, EV_TIMEOUT);
  endtask

  // Reset values of the configuration and the synchronizer delay
  task automatic test_default_debounce();
    test_name = "default_debounce";
    reset_dut();
    sigdet_async = 1'b1;
    adc_valid = 1'b1;
    expect_run(HRX_SEQ_RESET, 1, EV_NONE);
    while (cycle < 18) begin
      expect_cycle(HRX_SEQ_WAIT_SD, 1'b0, EV_NONE);
      check(!seq_csr_status.sigdet, "sigdet status before cycle 18");
      next_cycle();
    end
    check(seq_csr_status.sigdet, "sigdet status in cycle 18");
    expect_run(HRX_SEQ_FREQ, 12, EV_NONE);

    // A one-cycle drop of the pin in cycle 30 reaches the state in cycle 33
    sigdet_async = 1'b0;
    next_cycle();
    sigdet_async = 1'b1;
    expect_run(HRX_SEQ_FREQ, 2, EV_NONE);
    check(cycle == 33, "cycle 33");
    expect_run(HRX_SEQ_WAIT_SD, 16, EV_LOS);
    expect_run(HRX_SEQ_FREQ, 2, EV_NONE);
  endtask

  // One-block windows: a window at exactly lock_limit is good, one error
  // more is bad, and errors of invalid blocks do not count
  task automatic test_limit();
    hrx_cfg_t cfg;
    test_name = "limit";
    reset_dut();
    cfg = small_cfg();
    cfg.seq.lock_window = 4'd0;
    cfg.seq.lock_good = 4'd1;
    commit(cfg);
    sigdet_async = 1'b1;
    adc_valid = 1'b1;
    lvl_seq_valid_s5 = 1'b1;
    expect_run(HRX_SEQ_RESET, 1, EV_NONE);
    expect_run(HRX_SEQ_WAIT_SD, 3, EV_NONE);
    expect_run(HRX_SEQ_FREQ, 2, EV_NONE);
    expect_run(HRX_SEQ_PHASE, 2, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_LVL, 1, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_FFE, 1, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_TGT, 1, EV_NONE);
    lvl_seq_errors_s5 = 8'd3;
    expect_run(HRX_SEQ_DETECT, 1, EV_NONE);
    expect_run(HRX_SEQ_LOCKED, 20, EV_LOCK);
    lvl_seq_errors_s5 = 8'd200;
    lvl_seq_valid_s5  = 1'b0;
    expect_run(HRX_SEQ_LOCKED, 10, EV_NONE);
    lvl_seq_errors_s5 = 8'd4;
    lvl_seq_valid_s5  = 1'b1;
    expect_run(HRX_SEQ_LOCKED, 2, EV_NONE);
    expect_run(HRX_SEQ_FREQ, 2, EV_LOL);
  endtask

  // A window of 1024 blocks with 128 errors each sums to 2^17, which only
  // the saturating sum sees as over the largest limit
  task automatic test_saturate();
    hrx_cfg_t cfg;
    test_name = "saturate";
    reset_dut();
    cfg = small_cfg();
    cfg.seq.watchdog = 24'd4000;
    cfg.seq.lock_window = 4'd10;
    cfg.seq.lock_good = 4'd1;
    cfg.seq.lock_fail = 4'd1;
    cfg.seq.lock_limit = 16'hFFFF;
    commit(cfg);
    sigdet_async = 1'b1;
    adc_valid = 1'b1;
    lvl_seq_valid_s5 = 1'b1;
    expect_run(HRX_SEQ_RESET, 1, EV_NONE);
    expect_run(HRX_SEQ_WAIT_SD, 3, EV_NONE);
    expect_run(HRX_SEQ_FREQ, 2, EV_NONE);
    expect_run(HRX_SEQ_PHASE, 2, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_LVL, 1, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_FFE, 1, EV_NONE);
    expect_run(HRX_SEQ_ADAPT_TGT, 1, EV_NONE);
    expect_run(HRX_SEQ_DETECT, 1024, EV_NONE);
    lvl_seq_errors_s5 = 8'd128;
    expect_run(HRX_SEQ_LOCKED, 1024, EV_LOCK);
    expect_run(HRX_SEQ_FREQ, 2, EV_LOL);
  endtask

  // Random inputs and commits with small timers, checked by the bound
  // checker's assertions
  task automatic test_random();
    hrx_cfg_t cfg;
    int commits;
    int locks;
    int timeouts;
    int scans;
    int reloads;
    int hold_left;
    test_name = "random";
    reset_dut();
    cfg = small_cfg();
    commit(cfg);
    commits = 0;
    locks = 0;
    timeouts = 0;
    scans = 0;
    reloads = 0;
    hold_left = 0;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      // The hold follows each burst for up to 30 cycles, as hrx_lf's would
      if (seq_lane_ctrl.eye_active) begin
        hold_left = $urandom_range(0, 30);
      end else if (hold_left > 0) begin
        hold_left--;
      end
      lf_seq_eye_hold_s7 = seq_lane_ctrl.eye_active || hold_left > 0 ||
          $urandom_range(0, 99) == 0;
      sigdet_async = ($urandom_range(0, 199) != 0);
      adc_valid = ($urandom_range(0, 299) != 0);
      lvl_seq_valid_s5 = ($urandom_range(0, 9) != 0);
      lvl_seq_errors_s5 = ($urandom_range(0, 15) == 0) ? 8'($urandom_range(0, 255)) : 8'd0;
      lvl_seq_spacing_ok = ($urandom_range(0, 299) != 0);
      for (int a = 0; a < HRX_LEVELS; a++) begin
        lvl_seq_levels_s5[a] = ($urandom_range(0, 49) == 0) ? 8'd0 : 8'($urandom_range(3, 5));
      end
      if ($urandom_range(0, 149) == 0) begin
        cfg.seq.sd_debounce = 16'($urandom_range(0, 4));
        cfg.seq.t_freq = 20'($urandom_range(0, 6));
        cfg.seq.t_phase = 20'($urandom_range(0, 6));
        cfg.seq.t_adapt = 20'($urandom_range(0, 4));
        cfg.seq.watchdog = 24'($urandom_range(0, 120));
        cfg.seq.lock_window = 4'($urandom_range(0, 3));
        cfg.seq.lock_good = 4'($urandom_range(0, 4));
        cfg.seq.lock_fail = 4'($urandom_range(0, 4));
        cfg.seq.lock_limit = 16'($urandom_range(0, 300));
        cfg.mon.eye_en = 1'($urandom_range(0, 1));
        cfg.mon.burst = 8'($urandom_range(0, 4));
        cfg.mon.dwell = 16'($urandom_range(0, 9));
        cfg.lane.mode = ($urandom_range(0, 3) == 0) ? HRX_MODE_PAM4_26G : HRX_MODE_PAM4_53G;
        commit(cfg);
        commits++;
      end
      if (seq_csr_status.lock_event) locks++;
      if (seq_csr_status.timeout_event) timeouts++;
      if (seq_csr_status.eye_done_event) scans++;
      if (seq_lane_reload) reloads++;
      check(!$isunknown(seq_lane_ctrl) && !$isunknown(seq_csr_status), "outputs known");
      next_cycle();
    end
    $display("random: %0d commits, %0d locks, %0d timeouts, %0d scans, %0d reload cycles", commits,
             locks, timeouts, scans, reloads);
    check(locks > 10 && timeouts > 10 && scans > 2 && reloads > 10,
          "random run reaches lock, timeout, scans and reloads");
  endtask

  initial begin
    string cases_dir;
    cycle = 0;
    test_name = "start";
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases/seq";
    replay_all(cases_dir);
    test_climb();
    test_eye_hold();
    test_eye_at_lock();
    test_eye_lead_load();
    test_flapping();
    test_restart_flood();
    test_default_debounce();
    test_limit();
    test_saturate();
    test_random();
    finish_run();
  end

endmodule

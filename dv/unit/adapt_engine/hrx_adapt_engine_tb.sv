// Random stimulus against a cycle model of the adaptation engine
module hrx_adapt_engine_tb
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 16
);

  localparam int TAPS = HRX_FFE_TAPS;
  localparam int HISTORY = TAPS - 1;
  localparam longint INT_MAX = (longint'(1) << 24) - 1;
  localparam longint INT_MIN = -(longint'(1) << 24);
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 3;

  `include "dv/unit/common/hrx_unit_harness.svh"

  hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1;
  hrx_side_t tiadc_ffe_side_s1;
  hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4;
  logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5;
  hrx_cfg_t csr_lane_cfg;
  hrx_seq_ctrl_t seq_lane_ctrl;
  logic lf_lvl_sparse;
  logic seq_lane_reload;
  hrx_tap_t [TAPS-1:0] adapt_ffe_bank;
  logic adapt_ffe_swap;

  hrx_adapt #(
      .SYMBOLS(SYMBOLS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
      .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .lvl_adapt_err_s5(lvl_adapt_err_s5),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lf_lvl_sparse(lf_lvl_sparse),
      .seq_lane_reload(seq_lane_reload),
      .adapt_ffe_bank(adapt_ffe_bank),
      .adapt_ffe_swap(adapt_ffe_swap)
  );

  // Model state
  longint integ[TAPS];
  int phase;
  int round_number;
  bit live;
  bit swap;
  int history[HISTORY];
  hrx_cfg_t copy;
  bit copy_epoch;
  int z[SYMBOLS + HISTORY];
  bit occupied_seen;
  int err[SYMBOLS];
  bit coarse;
  int round_main;

  int swaps = 0;
  int updates = 0;
  int reloads = 0;
  int preset_reloads = 0;
  int rail_hits = 0;
  int swaps_before;
  int tap_reload_swaps = 0;
  int sequencer_reloads = 0;
  int sequencer_reload_loads = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL cycle phase %0d: %s", phase, what);
    end
  endtask

  function automatic longint floor_div(input longint value, input int shift);
    return value >>> shift;
  endfunction

  function automatic int sgn(input int value);
    return value > 0 ? 1 : (value < 0 ? -1 : 0);
  endfunction

  // Step, leak and saturation for one tap, as written in the unit document
  function automatic longint model_update(input int tap, input longint value);
    longint gradient;
    longint u;
    longint v;
    longint l;
    longint sum;
    int d;
    int s;
    d = copy.adapt.decim < 3 ? 3 : int'(copy.adapt.decim);
    gradient = 0;
    for (int k = 0; k < SYMBOLS; k++) begin
      if ((k % (1 << d)) == (round_number % (1 << d))) begin
        if (copy.adapt.ffe_sign_sign) begin
          gradient += sgn(err[k]) * sgn(z[k-tap+HISTORY]) * 512;
        end else begin
          gradient += longint'(err[k]) * z[k-tap+HISTORY];
        end
      end
    end
    s = int'(copy.adapt.mu_ffe);
    if (coarse) s = s >= 4 ? s - 4 : 0;
    u   = -gradient * 512;
    v   = s == 0 ? u : floor_div(u + (longint'(1) << (s - 1)), s);
    l   = copy.adapt.leak == 0 ? 0 : floor_div(value, 20 - int'(copy.adapt.leak));
    sum = value + v - l;
    if (sum > INT_MAX) sum = INT_MAX;
    if (sum < INT_MIN) sum = INT_MIN;
    if (sum == INT_MAX || sum == INT_MIN) rail_hits++;
    return sum;
  endfunction

  // Start taps as the FFE document gives them: FFE_TAP, or with adaptation on
  // and no free entry programmed, the first post-cursor preset
  function automatic longint start_tap(input hrx_cfg_t cfg, input int j);
    int main;
    int scaled;
    bit programmed;
    main = int'(cfg.ffe.main_pos);
    programmed = 1'b0;
    for (int i = 0; i < TAPS; i++) begin
      if (i != main && i != main - 1 && cfg.ffe.tap[i] != 0) programmed = 1'b1;
    end
    if (!cfg.adapt.ffe_en || programmed || main > TAPS - 2) return longint'(cfg.ffe.tap[j]);
    scaled = int'(cfg.ffe.main_tap);
    if (cfg.lane.mode != HRX_MODE_PAM4_53G) return j == main + 1 ? -floor_div(scaled, 3) : 0;
    if (j == main + 1) return -floor_div(scaled, 1);
    if (j == main + 2) return floor_div(scaled, 3);
    if (j == main + 3) return -floor_div(scaled, 3);
    return 0;
  endfunction

  function automatic bit start_differs(input hrx_cfg_t old_cfg, input hrx_cfg_t new_cfg);
    for (int j = 0; j < TAPS; j++) begin
      if (start_tap(old_cfg, j) != start_tap(new_cfg, j)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One clock edge of the model, with the inputs of the cycle now ending
  task automatic model_edge();
    bit load;
    bit reload;
    bit hold;
    bit live_next;
    bit seen[4];
    int next_history[HISTORY];
    int stream[SYMBOLS + HISTORY];

    for (int q = 0; q < HISTORY; q++) stream[q] = history[q];
    for (int k = 0; k < SYMBOLS; k++) stream[HISTORY+k] = int'(tiadc_ffe_sample_s1[k]);

    load = tiadc_ffe_side_s1.epoch != copy_epoch;
    reload = seq_lane_reload ||
        (load && (hrx_cfg_restarts(copy, csr_lane_cfg) || !csr_lane_cfg.adapt.ffe_en ||
                  start_differs(copy, csr_lane_cfg)));
    hold = !seq_lane_ctrl.ffe_adapt || seq_lane_ctrl.eye_active || lf_lvl_sparse ||
        !copy.adapt.ffe_en || seq_lane_reload;
    if (seq_lane_reload) sequencer_reloads++;
    if (seq_lane_reload && load) sequencer_reload_loads++;

    if (swap && reload && copy.ffe.tap != csr_lane_cfg.ffe.tap) tap_reload_swaps++;

    if (phase == 0) begin
      for (int q = 0; q < SYMBOLS + HISTORY; q++) z[q] = stream[q];
    end
    if (phase == 3) begin
      seen = '{default: 0};
      for (int k = 0; k < SYMBOLS; k++) seen[mlse_pd_dec_s4[k].sym] = 1'b1;
      occupied_seen = copy.lane.mode == HRX_MODE_NRZ_26G ? (seen[0] && seen[3]) :
          (seen[0] && seen[1] && seen[2] && seen[3]);
    end
    if (phase == 4) begin
      for (int k = 0; k < SYMBOLS; k++) err[k] = int'($signed(lvl_adapt_err_s5[k]));
      coarse = seq_lane_ctrl.ffe_coarse;
      round_main = int'(copy.ffe.main_pos);
    end

    // Updates, then a reload over them
    if (phase >= 7 && phase <= 30 && live && !reload) begin
      int tap;
      tap = phase - 7;
      if (tap != round_main && tap != round_main - 1) begin
        integ[tap] = model_update(tap, integ[tap]);
        updates++;
      end
    end
    // The reload takes the start taps of the block's own bank
    if (reload) begin
      hrx_cfg_t start_cfg;
      start_cfg = load ? csr_lane_cfg : copy;
      for (int j = 0; j < TAPS; j++) begin
        integ[j] = start_tap(start_cfg, j) <<< 16;
        if (start_tap(start_cfg, j) != longint'(start_cfg.ffe.tap[j])) preset_reloads++;
      end
      reloads++;
    end

    case (phase)
      0: live_next = tiadc_ffe_side_s1.valid && !hold;
      3: live_next = live && !hold && !load && occupied_seen;
      31: live_next = 1'b0;
      default: live_next = live && !hold && !load;
    endcase
    swap = phase == 30 && live_next;
    live = live_next;

    for (int q = 0; q < HISTORY; q++) next_history[q] = stream[SYMBOLS+q];
    history = next_history;
    if (load) begin
      copy = csr_lane_cfg;
      copy_epoch = tiadc_ffe_side_s1.epoch;
    end
    if (phase == 31) round_number = (round_number + 1) % (1 << 15);
    phase = (phase + 1) % 32;
  endtask

  task automatic compare();
    for (int j = 0; j < TAPS; j++) begin
      check(int'(adapt_ffe_bank[j]) == int'(integ[j] >>> 16), $sformatf(
            "tap %0d is %0d, model %0d", j, adapt_ffe_bank[j], integ[j] >>> 16));
    end
    check(adapt_ffe_swap == swap, $sformatf("swap %0b, model %0b", adapt_ffe_swap, swap));
    if (swap) swaps++;
  endtask

  // Stimulus profile of one test section
  int hold_percent;
  int commit_percent;
  int error_span;
  int levels_used;
  bit tap_at_round_end = 1'b0;
  int reload_percent = 0;

  task automatic drive();
    for (int k = 0; k < SYMBOLS; k++) begin
      tiadc_ffe_sample_s1[k] = hrx_sample_t'($urandom_range(127));
      mlse_pd_dec_s4[k] = '0;
      mlse_pd_dec_s4[k].sym = 2'($urandom_range(levels_used - 1));
      lvl_adapt_err_s5[k] = HRX_ERR_W'(int'($urandom_range(2 * error_span)) - error_span);
    end
    tiadc_ffe_side_s1.valid = $urandom_range(99) < 97;
    seq_lane_ctrl = '0;
    seq_lane_ctrl.ffe_adapt = $urandom_range(99) >= hold_percent;
    seq_lane_ctrl.eye_active = $urandom_range(199) < hold_percent;
    seq_lane_ctrl.ffe_coarse = $urandom_range(1);
    lf_lvl_sparse = $urandom_range(999) < 5 * hold_percent;
    seq_lane_reload = $urandom_range(999) < reload_percent;
    if ($urandom_range(999) < commit_percent) begin
      case ($urandom_range(
          9
      ))
        0: csr_lane_cfg.ffe.tap[$urandom_range(TAPS-1)] = hrx_tap_t'($urandom_range(511));
        1: csr_lane_cfg.ffe.main_pos = 5'($urandom_range(TAPS - 1));
        2: csr_lane_cfg.adapt.ffe_en = ~csr_lane_cfg.adapt.ffe_en;
        3: csr_lane_cfg.lane.mode = hrx_mode_e'($urandom_range(2));
        4: csr_lane_cfg.adapt.ffe_sign_sign = ~csr_lane_cfg.adapt.ffe_sign_sign;
        5: csr_lane_cfg.adapt.mu_ffe = 4'($urandom_range(15));
        6: csr_lane_cfg.adapt.leak = 4'($urandom_range(15));
        7: csr_lane_cfg.ffe.tap = '0;
        8: csr_lane_cfg.ffe.main_tap = hrx_tap_t'($urandom_range(511));
        default: csr_lane_cfg.adapt.decim = 4'($urandom_range(9));
      endcase
      tiadc_ffe_side_s1.epoch = ~tiadc_ffe_side_s1.epoch;
    end
    if (tap_at_round_end && phase == 31) begin
      int tap;
      tap = $urandom_range(TAPS - 1);
      csr_lane_cfg.ffe.tap[tap] = csr_lane_cfg.ffe.tap[tap] + 1'b1;
      tiadc_ffe_side_s1.epoch = ~tiadc_ffe_side_s1.epoch;
    end
  endtask

  task automatic run_section(input string name, input int cycles);
    int failed_before;
    failed_before = failed;
    repeat (cycles) begin
      compare();
      drive();
      model_edge();
      tick();
    end
    $display("%s: %0d cycles, %0d new failures", name, cycles, failed - failed_before);
  endtask

  task automatic drive_reset_values();
    csr_lane_cfg = HRX_CFG_DEFAULT;
    tiadc_ffe_side_s1 = '0;
    tiadc_ffe_sample_s1 = '0;
    mlse_pd_dec_s4 = '0;
    lvl_adapt_err_s5 = '0;
    seq_lane_ctrl = '0;
    lf_lvl_sparse = 1'b0;
    seq_lane_reload = 1'b0;
  endtask

  initial begin
    copy = HRX_CFG_DEFAULT;
    copy_epoch = 1'b0;
    for (int j = 0; j < TAPS; j++) integ[j] = start_tap(HRX_CFG_DEFAULT, j) <<< 16;
    for (int q = 0; q < HISTORY; q++) history[q] = 0;
    phase = 0;
    round_number = 0;
    live = 1'b0;
    swap = 1'b0;
    reset_dut();

    // Plain LMS at the reset configuration, all levels present
    hold_percent = 0;
    commit_percent = 0;
    error_span = 200;
    levels_used = 4;
    run_section("lms", 3000);

    // Large errors and small shifts drive the taps onto both rails
    csr_lane_cfg.adapt.mu_ffe = 4'd0;
    csr_lane_cfg.adapt.decim = 4'd0;
    tiadc_ffe_side_s1.epoch = ~tiadc_ffe_side_s1.epoch;
    error_span = 1023;
    run_section("rails", 3000);

    // Sign-sign with leakage and decimation
    csr_lane_cfg.adapt.ffe_sign_sign = 1'b1;
    csr_lane_cfg.adapt.mu_ffe = 4'd3;
    csr_lane_cfg.adapt.leak = 4'd9;
    csr_lane_cfg.adapt.decim = 4'd4;
    tiadc_ffe_side_s1.epoch = ~tiadc_ffe_side_s1.epoch;
    error_span = 300;
    run_section("sign_sign", 3000);

    // Two levels only, which the occupancy test must reject in PAM4
    levels_used = 2;
    csr_lane_cfg.adapt.ffe_sign_sign = 1'b0;
    csr_lane_cfg.adapt.leak = 4'd0;
    tiadc_ffe_side_s1.epoch = ~tiadc_ffe_side_s1.epoch;
    swaps_before = swaps;
    run_section("two_levels", 2000);
    check(swaps == swaps_before, "no swap from blocks with two levels");

    // A new FFE_TAP committed in the last phase of every round, so the
    // reload meets the round's swap
    levels_used = 4;
    tap_at_round_end = 1'b1;
    run_section("tap_commit_at_swap", 2000);
    tap_at_round_end = 1'b0;
    check(tap_reload_swaps > 10, $sformatf("%0d FFE_TAP commits met a swap", tap_reload_swaps));

    // Holds and commits of every kind
    levels_used = 4;
    hold_percent = 3;
    commit_percent = 20;
    run_section("holds_commits", 20000);

    // Sequencer reloads in any phase, among them reloads in load cycles
    // whose commit brings other start taps
    reload_percent = 20;
    commit_percent = 100;
    run_section("sequencer_reloads", 8000);
    reload_percent = 0;
    check(sequencer_reloads > 50 && sequencer_reload_loads > 3, $sformatf(
          "%0d sequencer reloads, %0d in load cycles", sequencer_reloads, sequencer_reload_loads));

    $display("swaps %0d, tap updates %0d, reloads %0d (%0d preset taps), rail hits %0d", swaps,
             updates, reloads, preset_reloads, rail_hits);
    check(swaps > 50 && updates > 1000 && reloads > 20 && preset_reloads > 5 && rail_hits > 0,
          "stimulus reached swaps, updates, reloads, the preset and the rails");
    finish_run();
  end

endmodule

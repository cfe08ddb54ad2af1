// Random test of the Viterbi path of hrx_mlse against a direct Viterbi.
// Blocks with random data, epochs, gaps, modes, margins, table forms and
// full-scale runs are announced at s2 and go in at s3 a cycle later. Every block is predicted from the stimulus
// alone with unwrapped path metrics, and compared when it leaves at s56.
// Directed pairs of blocks follow, with a competing path exactly at the
// low-confidence margin and one step either side of it.
module hrx_mlse_engine_tb
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
);

  localparam int MLSE_BLOCK = (SYMBOLS % 24 == 0) ? 24 : 8;
  localparam int ENGINES = SYMBOLS / MLSE_BLOCK;
  localparam int STEPS = HRX_MLSE_WARMUP + MLSE_BLOCK + HRX_MLSE_LOOKAHEAD;
  localparam int CYCLES = (SYMBOLS > 16) ? 1500 : 6000;
  localparam int RESET_CYCLES = 3;
  localparam int SPREAD_MAX = (HRX_BM_DIST_MAX * HRX_BM_DIST_MAX) >> HRX_BM_SQ_SHIFT;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int TIE_CASES = 8;
  localparam int NEAR_CASES = 4;
  localparam int NO_GAP = 1 << 30;

  `include "dv/unit/common/hrx_unit_harness.svh"

  typedef struct {
    hrx_y_t [SYMBOLS-1:0] y;
    hrx_side_t side;
    hrx_mode_e mode;
    logic [7:0] margin;
  } block_t;

  typedef struct {
    int due;
    bit directed;
    hrx_mode_e mode;
    logic [7:0] margin;
    hrx_side_t side;
    hrx_dec_t [SYMBOLS-1:0] dec;
  } expect_t;

  typedef struct {
    hrx_y_t [SYMBOLS-1:0] y;
    hrx_mode_e mode;
    logic [7:0] margin;
    bit opens_epoch;
  } tie_block_t;

  logic test_mode;
  hrx_y_t [SYMBOLS-1:0] ffe_mlse_y_s3;
  hrx_side_t ffe_mlse_side_s3;
  hrx_side_t ffe_mlse_side_s2;
  hrx_y_t [SYMBOLS-1:0] y_s2;
  hrx_cfg_t csr_lane_cfg;
  hrx_lvl_forms_t lvl_mlse_tbl;
  hrx_seq_ctrl_t seq_lane_ctrl;
  hrx_side_t mlse_pd_side_s4;
  hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4;
  hrx_y_t [SYMBOLS-1:0] mlse_lvl_y_s4;
  hrx_side_t mlse_out_side_s56;
  hrx_dec_t [SYMBOLS-1:0] mlse_out_dec_s56;

  int mlse_blocks;
  int lowconf_seen;

  hrx_mlse #(
      .SYMBOLS(SYMBOLS),
      .MLSE_BLOCK(MLSE_BLOCK),
      .ACS_PER_STAGE(1)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .ffe_mlse_y_s3(ffe_mlse_y_s3),
      .ffe_mlse_side_s3(ffe_mlse_side_s3),
      .ffe_mlse_side_s2(ffe_mlse_side_s2),
      .csr_lane_cfg(csr_lane_cfg),
      .lvl_mlse_tbl(lvl_mlse_tbl),
      .seq_lane_ctrl(seq_lane_ctrl),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .mlse_out_side_s56(mlse_out_side_s56),
      .mlse_out_dec_s56(mlse_out_dec_s56)
  );

  // Reference Viterbi
  function automatic int branch_metric(input int x, input int target, input bit nrz);
    int distance;
    distance = 4 * x - target;
    if (distance < 0) distance = -distance;
    distance = distance >> (nrz ? HRX_BM_DIST_SHIFT_NRZ : HRX_BM_DIST_SHIFT);
    if (distance > HRX_BM_DIST_MAX) distance = HRX_BM_DIST_MAX;
    return (distance * distance) >> HRX_BM_SQ_SHIFT;
  endfunction

  // gap[n] is the smallest metric excess over the best state of a state that
  // decides symbol n differently, NO_GAP when every state agrees
  task automatic viterbi(input int x[], input bit live[], input int target[16], input bit nrz,
                         input int margin, input int engine, output hrx_dec_t [MLSE_BLOCK-1:0] dec,
                         output int gap[MLSE_BLOCK]);
    int pm[4];
    int pm_new[4];
    int survivor[4][MLSE_BLOCK];
    int survivor_new[4][MLSE_BLOCK];
    int best;
    for (int s = 0; s < 4; s++) begin
      pm[s] = 0;
      for (int n = 0; n < MLSE_BLOCK; n++) survivor[s][n] = 0;
    end
    // Not unrolled, because two inlined copies over 48 steps would bloat the
    // C++ that Verilator writes for the 144-symbol build
    /*verilator unroll_disable*/
    for (int j = 0; j < STEPS; j++) begin
      int i;
      i = engine * MLSE_BLOCK - HRX_MLSE_WARMUP + j;
      for (int a = 0; a < 4; a++) begin
        int chosen;
        int smallest;
        chosen   = -1;
        smallest = 0;
        for (int p = 0; p < 4; p++) begin
          int candidate;
          if (nrz && (p == 1 || p == 2)) continue;
          candidate = pm[p] +
              (live[i+HRX_MLSE_WARMUP] ? branch_metric(x[i+HRX_MLSE_WARMUP], target[4*a+p], nrz) : 0);
          if (chosen < 0 || candidate < smallest) begin
            chosen   = p;
            smallest = candidate;
          end
        end
        pm_new[a] = smallest;
        survivor_new[a] = survivor[chosen];
        if (j >= HRX_MLSE_WARMUP && j < HRX_MLSE_WARMUP + MLSE_BLOCK) begin
          survivor_new[a][j-HRX_MLSE_WARMUP] = a;
        end
      end
      pm = pm_new;
      survivor = survivor_new;
      for (int s = 0; s < 4; s++) begin
        int low;
        int high;
        low  = pm[0];
        high = pm[0];
        for (int r = 1; r < 4; r++) begin
          low  = (pm[r] < low) ? pm[r] : low;
          high = (pm[r] > high) ? pm[r] : high;
        end
        if (high - low > SPREAD_MAX) begin
          failed++;
          $display("FAIL reference spread %0d", high - low);
        end
      end
    end
    best = 0;
    for (int s = 1; s < 4; s++) begin
      if (nrz && (s == 1 || s == 2)) continue;
      if (pm[s] < pm[best]) best = s;
    end
    for (int n = 0; n < MLSE_BLOCK; n++) begin
      dec[n].sym = HRX_SYM_W'(survivor[best][n]);
      dec[n].esign = 1'b0;
      dec[n].lowconf = 1'b0;
      gap[n] = NO_GAP;
      for (int s = 0; s < 4; s++) begin
        if (nrz && (s == 1 || s == 2)) continue;
        if (pm[s] - pm[best] < margin && survivor[s][n] != survivor[best][n]) dec[n].lowconf = 1'b1;
        if (survivor[s][n] != survivor[best][n] && pm[s] - pm[best] < gap[n]) begin
          gap[n] = pm[s] - pm[best];
        end
      end
    end
  endtask

  // Stimulus
  hrx_mode_e mode_drive;
  logic [7:0] margin_drive;
  logic epoch_drive;
  hrx_detect_e detect_drive;
  int style;
  int style_left;
  int previous_level;
  int post_cursor;

  function automatic int clamp(input int value, input int low, input int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic int level_value(input int level);
    return 256 * level - 384;
  endfunction

  task automatic draw_table();
    post_cursor = $urandom_range(0, 96);
    for (int form = 0; form < HRX_LVL_FORMS; form++) begin
      int scale;
      scale = $urandom_range(80, 120);
      for (int a = 0; a < 4; a++) begin
        for (int p = 0; p < 4; p++) begin
          int value;
          if ($urandom_range(0, 19) == 0) begin
            value = $urandom_range(0, 1023) - 512;
          end else begin
            value = (level_value(a) * scale) / 100 + (level_value(p) * post_cursor) / 384 +
                $urandom_range(0, 16) - 8;
          end
          lvl_mlse_tbl[form].target[4*a+p] = hrx_tgt_t'(clamp(value, -512, 511));
        end
        if (a < 3) begin
          for (int p = 0; p < 4; p++) begin
            lvl_mlse_tbl[form].thr[3*p+a] = hrx_tgt_t
                '(clamp((level_value(a) + level_value(a + 1)) / 2 + $urandom_range(0, 20) - 10,
                        -512, 511));
          end
        end
      end
    end
  endtask

  task automatic draw_block();
    if (style_left == 0) begin
      style = $urandom_range(0, 10);
      style_left = $urandom_range(5, 60);
      // Zero samples on the reset table tie the paths through levels 1 and 2
      // exactly, which puts state metrics right on the margin boundary
      if (style == 10) begin
        for (int form = 0; form < HRX_LVL_FORMS; form++) begin
          for (int branch = 0; branch < HRX_TARGETS; branch++) begin
            lvl_mlse_tbl[form].target[branch] = hrx_tgt_t'(level_value(branch / 4));
          end
        end
      end
    end
    style_left--;
    for (int k = 0; k < SYMBOLS; k++) begin
      int level;
      int value;
      level = $urandom_range(0, 3);
      if (mode_drive == HRX_MODE_NRZ_26G) level = (level >= 2) ? 3 : 0;
      case (style)
        0:  value = $urandom_range(0, 255) - 128;
        1:  value = 127;
        2:  value = -128;
        3:  value = (k % 2 == 0) ? 127 : -128;
        10: value = ($urandom_range(0, 3) == 0) ? 64 * $urandom_range(0, 2) - 64 : 0;
        default: begin
          value = (int'(lvl_mlse_tbl[{1'b0, mode_drive == HRX_MODE_NRZ_26G}].target[4*level+
                  previous_level]) + $urandom_range(0, 160) - 80) / 4;
        end
      endcase
      y_s2[k] = hrx_y_t'(clamp(value, -128, 127));
      previous_level   = level;
    end
  endtask

  task automatic drive_cycle();
    if ($urandom_range(0, 59) == 0) begin
      epoch_drive = !epoch_drive;
      mode_drive = ($urandom_range(0, 2) == 0) ?
          HRX_MODE_NRZ_26G : ($urandom_range(0, 1) == 0) ? HRX_MODE_PAM4_53G : HRX_MODE_PAM4_26G;
      case ($urandom_range(
          0, 3
      ))
        0: margin_drive = 8'd0;
        1: margin_drive = 8'd8;
        2: margin_drive = 8'd255;
        default: margin_drive = 8'($urandom_range(0, 40));
      endcase
      detect_drive = ($urandom_range(0, 3) == 0) ? HRX_DETECT_DFE1 : HRX_DETECT_MLSE;
    end
    // The active configuration runs ahead of the epoch now and then, which
    // the copy must not see
    csr_lane_cfg.lane.mode = ($urandom_range(0, 7) == 0) ? HRX_MODE_PAM4_26G : mode_drive;
    csr_lane_cfg.lane.lowconf_margin = ($urandom_range(0, 7) == 0) ? 8'd77 : margin_drive;
    if (style != 10 && $urandom_range(0, 29) == 0) draw_table();
    ffe_mlse_side_s2.valid = $urandom_range(0, 24) != 0;
    ffe_mlse_side_s2.epoch = epoch_drive;
    ffe_mlse_side_s2.marker = 1'($urandom_range(0, 1));
    ffe_mlse_side_s2.detect = detect_drive;
    test_mode = $urandom_range(0, 199) == 0;
    draw_block();
  endtask

  // Configuration copy of the unit, restated: a block that opens an epoch
  // takes the active values of its cycle at s2
  hrx_mode_e copy_mode;
  logic [7:0] copy_margin;
  logic copy_epoch;

  block_t block_s2;
  block_t block_s3;
  block_t block_s4;
  block_t block_s5;
  expect_t expected[$];

  // Directed blocks at the low-confidence boundary
  tie_block_t tie_blocks[$];
  int tie_at_margin;
  int tie_near_margin;
  int directed_blocks;
  int directed_passed;
  int directed_failed;

  // On this table every state's cheapest predecessor is itself, because the
  // cross branches sit at a saturated distance from samples near zero. The
  // four survivors then never merge, so every decision has a competing path.
  task automatic set_tie_table();
    for (int form = 0; form < HRX_LVL_FORMS; form++) begin
      for (int a = 0; a < 4; a++) begin
        for (int p = 0; p < 4; p++) begin
          lvl_mlse_tbl[form].target[4*a+p] = hrx_tgt_t'((a == p) ? 16 * a - 24 : 511);
          if (a < 3) begin
            lvl_mlse_tbl[form].thr[3*p+a] = hrx_tgt_t'((level_value(a) + level_value(a + 1)) / 2);
          end
        end
      end
    end
  endtask

  // Gaps of a block that opens its epoch, with the next block live behind it
  task automatic block_gaps(input hrx_y_t [SYMBOLS-1:0] y, input hrx_y_t [SYMBOLS-1:0] y_next,
                            input bit nrz, output int gap[SYMBOLS]);
    int x[];
    bit live[];
    int target[16];
    hrx_dec_t [MLSE_BLOCK-1:0] engine_dec;
    int engine_gap[MLSE_BLOCK];

    x = new[SYMBOLS + HRX_MLSE_WARMUP + HRX_MLSE_LOOKAHEAD];
    live = new[SYMBOLS + HRX_MLSE_WARMUP + HRX_MLSE_LOOKAHEAD];
    for (int i = 0; i < HRX_MLSE_WARMUP; i++) begin
      x[i] = 0;
      live[i] = 1'b0;
    end
    for (int k = 0; k < SYMBOLS; k++) begin
      x[k+HRX_MLSE_WARMUP] = int'(y[k]);
      live[k+HRX_MLSE_WARMUP] = 1'b1;
    end
    for (int k = 0; k < HRX_MLSE_LOOKAHEAD; k++) begin
      x[SYMBOLS+HRX_MLSE_WARMUP+k] = int'(y_next[k]);
      live[SYMBOLS+HRX_MLSE_WARMUP+k] = 1'b1;
    end
    for (int branch = 0; branch < 16; branch++) begin
      target[branch] = int'(lvl_mlse_tbl[{1'b0, nrz}].target[branch]);
    end

    for (int engine = 0; engine < ENGINES; engine++) begin
      viterbi(x, live, target, nrz, 0, engine, engine_dec, engine_gap);
      for (int n = 0; n < MLSE_BLOCK; n++) gap[engine*MLSE_BLOCK+n] = engine_gap[n];
    end
  endtask

  // Random pairs of blocks are searched for a decision whose nearest
  // disagreeing path lies exactly 16 * m above the best one. Such a pair is
  // sent in three epochs of its own, with margins m - 1, m and m + 1, and the
  // decision is flagged at m + 1 only. Pairs at 16 * m - 1 and 16 * m + 1 go
  // once, with margin m.
  task automatic find_tie_blocks(input hrx_mode_e mode);
    int at_margin;
    int near_margin;
    bit nrz;
    nrz = mode == HRX_MODE_NRZ_26G;
    at_margin = 0;
    near_margin = 0;

    for (int attempt = 0; attempt < 20_000; attempt++) begin
      tie_block_t first;
      tie_block_t second;
      int gap[SYMBOLS];
      int span;
      if (at_margin >= TIE_CASES && near_margin >= NEAR_CASES) break;

      span = $urandom_range(1, 5);
      for (int k = 0; k < SYMBOLS; k++) begin
        first.y[k]  = hrx_y_t'($urandom_range(0, 2 * span) - span);
        second.y[k] = hrx_y_t'($urandom_range(0, 2 * span) - span);
      end
      first.mode = mode;
      second.mode = mode;
      first.opens_epoch = 1'b1;
      second.opens_epoch = 1'b0;
      block_gaps(first.y, second.y, nrz, gap);

      for (int k = 0; k < SYMBOLS; k++) begin
        int m;
        m = (gap[k] + 1) / 16;
        if (m < 1 || m > 30) continue;
        if (gap[k] == 16 * m && at_margin < TIE_CASES) begin
          for (int step = -1; step <= 1; step++) begin
            first.margin = 8'(m + step);
            second.margin = first.margin;
            tie_blocks.push_back(first);
            tie_blocks.push_back(second);
          end
          at_margin++;
          break;
        end
        if ((gap[k] == 16 * m - 1 || gap[k] == 16 * m + 1) && near_margin < NEAR_CASES) begin
          first.margin = 8'(m);
          second.margin = first.margin;
          tie_blocks.push_back(first);
          tie_blocks.push_back(second);
          near_margin++;
          break;
        end
      end
    end

    tie_at_margin += at_margin;
    tie_near_margin += near_margin;
    if (at_margin < TIE_CASES || near_margin < NEAR_CASES) begin
      failed++;
      $display("FAIL %s: %0d pairs at the margin and %0d beside it, wanted %0d and %0d",
               mode.name(), at_margin, near_margin, TIE_CASES, NEAR_CASES);
    end
  endtask

  task automatic drive_tie_block(input int index);
    if (tie_blocks[index].opens_epoch) epoch_drive = !epoch_drive;
    csr_lane_cfg.lane.mode = tie_blocks[index].mode;
    csr_lane_cfg.lane.lowconf_margin = tie_blocks[index].margin;
    ffe_mlse_side_s2.valid = 1'b1;
    ffe_mlse_side_s2.epoch = epoch_drive;
    ffe_mlse_side_s2.marker = 1'b0;
    ffe_mlse_side_s2.detect = HRX_DETECT_MLSE;
    test_mode = 1'b0;
    y_s2 = tie_blocks[index].y;
  endtask

  task automatic predict(input int cycle, input bit directed);
    int x[];
    bit live[];
    int target[16];
    bit nrz;
    bit live_previous;
    bit live_next;
    expect_t entry;
    hrx_dec_t [MLSE_BLOCK-1:0] engine_dec;
    int engine_gap[MLSE_BLOCK];
    x = new[SYMBOLS + HRX_MLSE_WARMUP + HRX_MLSE_LOOKAHEAD];
    live = new[SYMBOLS + HRX_MLSE_WARMUP + HRX_MLSE_LOOKAHEAD];
    nrz = block_s4.mode == HRX_MODE_NRZ_26G;
    live_previous = block_s5.side.valid && block_s5.side.epoch == block_s4.side.epoch;
    live_next = block_s3.side.valid && block_s3.side.epoch == block_s4.side.epoch;
    for (int i = -HRX_MLSE_WARMUP; i < SYMBOLS + HRX_MLSE_LOOKAHEAD; i++) begin
      if (i < 0) begin
        x[i+HRX_MLSE_WARMUP] = int'(block_s5.y[i+SYMBOLS]);
        live[i+HRX_MLSE_WARMUP] = live_previous;
      end else if (i < SYMBOLS) begin
        x[i+HRX_MLSE_WARMUP] = int'(block_s4.y[i]);
        live[i+HRX_MLSE_WARMUP] = 1'b1;
      end else begin
        x[i+HRX_MLSE_WARMUP] = int'(block_s3.y[i-SYMBOLS]);
        live[i+HRX_MLSE_WARMUP] = live_next;
      end
    end
    for (int branch = 0; branch < 16; branch++) begin
      target[branch] = int'(lvl_mlse_tbl[{1'b0, nrz}].target[branch]);
    end

    entry.due = cycle + HRX_DET_LAT;
    entry.directed = directed;
    entry.mode = block_s4.mode;
    entry.margin = block_s4.margin;
    entry.side = block_s4.side;
    entry.dec = mlse_pd_dec_s4;

    // Slicer blocks are decided again at s4 against the level means of the
    // block's mode, with the early error signs kept
    if (block_s4.side.detect == HRX_DETECT_SLICER) begin
      for (int k = 0; k < SYMBOLS; k++) begin
        int scaled;
        int distance;
        int level;
        bit close;
        scaled = int'(block_s4.y[k]) * (1 << HRX_TGT_FRAC);
        level = 0;
        close = 1'b0;
        for (int j = 0; j < HRX_THRESHOLDS / 4; j++) begin
          distance = scaled - int'(lvl_mlse_tbl[hrx_lvl_form(HRX_DETECT_SLICER, block_s4.mode)].thr[j]);
          if (distance >= 0) level++;
          if (distance < int'(block_s4.margin) * (1 << HRX_TGT_FRAC) &&
              -distance < int'(block_s4.margin) * (1 << HRX_TGT_FRAC)) close = 1'b1;
        end
        entry.dec[k].sym = HRX_SYM_W'(level);
        entry.dec[k].lowconf = close;
      end
    end

    if (block_s4.side.detect == HRX_DETECT_MLSE) begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        viterbi(x, live, target, nrz, int'(block_s4.margin) << HRX_LOWCONF_PM_SHIFT, engine,
                engine_dec, engine_gap);
        for (int n = 0; n < MLSE_BLOCK; n++) begin
          entry.dec[engine*MLSE_BLOCK+n].sym = engine_dec[n].sym;
          entry.dec[engine*MLSE_BLOCK+n].lowconf = engine_dec[n].lowconf;
        end
      end
    end
    expected.push_back(entry);
  endtask

  task automatic compare(input int cycle);
    expect_t entry;
    if (expected.size() == 0 || expected[0].due != cycle) return;
    entry = expected.pop_front();
    if (entry.directed) directed_blocks++;
    if (mlse_out_side_s56 !== entry.side) begin
      failed++;
      if (entry.directed) directed_failed++;
      $display("FAIL cycle %0d: side %h, expected %h", cycle, mlse_out_side_s56, entry.side);
      return;
    end
    if (entry.side.detect == HRX_DETECT_MLSE && !entry.directed) mlse_blocks++;
    for (int k = 0; k < SYMBOLS; k++) begin
      if (mlse_out_dec_s56[k] !== entry.dec[k]) begin
        failed++;
        if (entry.directed) directed_failed++;
        if (failed < 20) begin
          $display("FAIL cycle %0d symbol %0d (%s, mode %0d, margin %0d): %b, expected %b", cycle,
                   k, entry.side.detect.name(), entry.mode, entry.margin, mlse_out_dec_s56[k],
                   entry.dec[k]);
        end
      end else begin
        passed++;
        if (entry.directed) begin
          directed_passed++;
        end else if (entry.side.detect == HRX_DETECT_MLSE && entry.dec[k].lowconf) begin
          lowconf_seen++;
        end
      end
    end
  endtask

  task automatic drive_reset_values();
    test_mode = 1'b0;
    seq_lane_ctrl = '0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    ffe_mlse_side_s3 = '0;
    ffe_mlse_side_s2 = '0;
    ffe_mlse_y_s3 = '0;
    y_s2 = '0;
  endtask

  initial begin
    int drive_cycles;

    mode_drive = HRX_CFG_DEFAULT.lane.mode;
    margin_drive = HRX_CFG_DEFAULT.lane.lowconf_margin;
    epoch_drive = 1'b0;
    detect_drive = HRX_DETECT_MLSE;
    style_left = 0;
    previous_level = 0;
    mlse_blocks = 0;
    lowconf_seen = 0;
    tie_at_margin = 0;
    tie_near_margin = 0;
    directed_blocks = 0;
    directed_passed = 0;
    directed_failed = 0;
    copy_mode = HRX_CFG_DEFAULT.lane.mode;
    copy_margin = HRX_CFG_DEFAULT.lane.lowconf_margin;
    copy_epoch = 1'b0;
    block_s2.side = '0;
    block_s2.y = '0;
    block_s2.mode = copy_mode;
    block_s2.margin = copy_margin;
    block_s4.side = '0;
    block_s5.side = '0;
    drive_reset_values();
    draw_table();
    reset_dut();

    // Cycle t starts with the edge, then the inputs of t are driven. A block
    // driven in cycle t is at s2 in t and at s3 in t + 1, and the block at s3
    // in cycle 0 is the one at s2 in reset. The random blocks come first, then
    // the directed ones, then the drain.
    drive_cycles = CYCLES;
    for (int cycle = 0; cycle <= drive_cycles + 1 + HRX_DET_LAT; cycle++) begin
      if (cycle > 0) begin
        @(posedge clk);
        #1;
        block_s5 = block_s4;
        block_s4 = block_s3;
      end
      block_s3 = block_s2;
      ffe_mlse_side_s3 = ffe_mlse_side_s2;
      ffe_mlse_y_s3 = y_s2;
      if (cycle == CYCLES) begin
        set_tie_table();
        find_tie_blocks(HRX_MODE_PAM4_53G);
        find_tie_blocks(HRX_MODE_NRZ_26G);
        drive_cycles += tie_blocks.size();
      end
      if (cycle < CYCLES) begin
        drive_cycle();
      end else if (cycle < drive_cycles) begin
        drive_tie_block(cycle - CYCLES);
      end else begin
        ffe_mlse_side_s2.valid = 1'b0;
      end

      block_s2.y = y_s2;
      block_s2.side = ffe_mlse_side_s2;
      if (ffe_mlse_side_s2.epoch != copy_epoch) begin
        copy_epoch  = ffe_mlse_side_s2.epoch;
        copy_mode   = csr_lane_cfg.lane.mode;
        copy_margin = csr_lane_cfg.lane.lowconf_margin;
      end
      block_s2.mode   = copy_mode;
      block_s2.margin = copy_margin;
      #1;

      if (cycle >= 1 && cycle <= drive_cycles + 1) predict(cycle, cycle > CYCLES + 1);
      compare(cycle);
    end

    if (expected.size() > 0) begin
      failed++;
      $display("FAIL %0d blocks never compared", expected.size());
    end
    if (mlse_blocks < CYCLES / 2 || lowconf_seen == 0) begin
      failed++;
      $display("FAIL too little coverage: %0d mlse blocks, %0d low-confidence symbols",
               mlse_blocks, lowconf_seen);
    end
    if (directed_blocks != tie_blocks.size()) begin
      failed++;
      $display("FAIL %0d directed blocks compared, %0d sent", directed_blocks, tie_blocks.size());
    end
    $display("%0d mlse blocks, %0d low-confidence symbols", mlse_blocks, lowconf_seen);
    $display("margin ties: %0d blocks from %0d pairs at the margin and %0d beside it, %0d passed, %0d failed",
             directed_blocks, tie_at_margin, tie_near_margin, directed_passed, directed_failed);
    finish_run();
  end

endmodule

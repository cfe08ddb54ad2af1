// Window assembly and sample delay lines of the Viterbi engines.
// The window of the block at s4 is built from its own samples, the head of the
// block at s3 and the tail of the block before, which is still in the window
// register. Every window position then rides its own delay line only as far
// as the stage before its last step, and the engines tap the line there.
module hrx_mlse_window
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int MLSE_BLOCK = 24,
    localparam int ENGINES = SYMBOLS / MLSE_BLOCK,
    localparam int STEPS = HRX_MLSE_WARMUP + MLSE_BLOCK + HRX_MLSE_LOOKAHEAD
) (
    input  logic                                        clk,
    input  hrx_y_t   [    SYMBOLS-1:0]                  mlse_lvl_y_s4,
    input  hrx_y_t   [    SYMBOLS-1:0]                  ffe_mlse_y_s3,
    input  logic                                        mlse_live_previous_s4,
    input  logic                                        mlse_live_next_s4,
    input  hrx_tgt_t [HRX_TARGETS-1:0]                  mlse_engine_target_s4,
    input  logic                                        mlse_engine_nrz_s4,
    input  logic     [            7:0]                  mlse_engine_margin_s4,
    output hrx_y_t   [    ENGINES-1:0][      STEPS-1:0] window_sample_early,
    output logic     [    ENGINES-1:0][      STEPS-1:0] window_live_early,
    output hrx_tgt_t [      STEPS-1:0][HRX_TARGETS-1:0] window_target_early,
    output logic     [      STEPS-1:0]                  window_nrz,
    output logic     [      STEPS-1:0]                  window_nrz_early,
    output logic                                        window_end_nrz,
    output logic     [            7:0]                  window_end_margin
);

  localparam int POSITIONS = HRX_MLSE_WARMUP + SYMBOLS + HRX_MLSE_LOOKAHEAD;

  typedef struct packed {
    hrx_tgt_t [HRX_TARGETS-1:0] target;
    logic nrz;
    logic live_previous;
    logic live_next;
    logic [7:0] margin;
  } window_ctrl_t;

  // Last step of any engine that reads position p (p = i + warm-up)
  function automatic int last_use(input int p);
    int last;
    last = 0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (p - engine * MLSE_BLOCK >= 0 && p - engine * MLSE_BLOCK < STEPS) begin
        last = (p - engine * MLSE_BLOCK > last) ? p - engine * MLSE_BLOCK : last;
      end
    end
    return last;
  endfunction

  hrx_y_t [POSITIONS-1:0] window_entry;
  hrx_y_t [POSITIONS-1:0] window_y;
  window_ctrl_t window_ctrl_entry;
  window_ctrl_t window_ctrl[STEPS+1];

  // Window of the block at s4
  for (genvar p = 0; p < POSITIONS; p++) begin : g_entry
    if (p < HRX_MLSE_WARMUP) begin : g_previous
      assign window_entry[p] = window_y[p+SYMBOLS];
    end else if (p < HRX_MLSE_WARMUP + SYMBOLS) begin : g_own
      assign window_entry[p] = mlse_lvl_y_s4[p-HRX_MLSE_WARMUP];
    end else begin : g_next
      assign window_entry[p] = ffe_mlse_y_s3[p-HRX_MLSE_WARMUP-SYMBOLS];
    end
  end

  assign window_ctrl_entry = '{
          target: mlse_engine_target_s4,
          nrz: mlse_engine_nrz_s4,
          live_previous: mlse_live_previous_s4,
          live_next: mlse_live_next_s4,
          margin: mlse_engine_margin_s4
      };

  always_ff @(posedge clk) begin
    window_y <= window_entry;
    window_ctrl[0] <= window_ctrl_entry;
    for (int step = 1; step <= STEPS; step++) begin
      window_ctrl[step] <= window_ctrl[step-1];
    end
  end

  // Per-position delay lines and engine taps. A step takes its sample one
  // stage early, for its branch-metric register, so step 0 reads the window
  // before it is registered.
  for (genvar p = 0; p < POSITIONS; p++) begin : g_position
    localparam int LAST = last_use(p);

    if (LAST > 1) begin : g_delay
      hrx_y_t [LAST-1:0] line;
      hrx_y_t [LAST-1:1] delayed;

      always_ff @(posedge clk) begin
        delayed <= line[LAST-2:0];
      end

      assign line = {delayed, window_y[p]};

      for (genvar engine = 0; engine < ENGINES; engine++) begin : g_tap
        localparam int STEP = p - engine * MLSE_BLOCK;
        if (STEP == 0) begin : g_entry
          assign window_sample_early[engine][STEP] = window_entry[p];
        end else if (STEP > 0 && STEP < STEPS) begin : g_line
          assign window_sample_early[engine][STEP] = line[STEP-1];
        end
      end
    end else begin : g_short
      for (genvar engine = 0; engine < ENGINES; engine++) begin : g_tap
        localparam int STEP = p - engine * MLSE_BLOCK;
        if (STEP == 0) begin : g_entry
          assign window_sample_early[engine][STEP] = window_entry[p];
        end else if (STEP == 1) begin : g_register
          assign window_sample_early[engine][STEP] = window_y[p];
        end
      end
    end
  end

  // Controls of the window one stage before each step
  window_ctrl_t window_ctrl_early[STEPS];

  always_comb begin
    window_ctrl_early[0] = window_ctrl_entry;
    for (int step = 1; step < STEPS; step++) begin
      window_ctrl_early[step] = window_ctrl[step-1];
    end
  end

  // Dead positions of the neighbouring blocks
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine_live
    for (genvar step = 0; step < STEPS; step++) begin : g_step
      localparam int POSITION = engine * MLSE_BLOCK - HRX_MLSE_WARMUP + step;
      if (POSITION < 0) begin : g_previous
        assign window_live_early[engine][step] = window_ctrl_early[step].live_previous;
      end else if (POSITION >= SYMBOLS) begin : g_next
        assign window_live_early[engine][step] = window_ctrl_early[step].live_next;
      end else begin : g_own
        assign window_live_early[engine][step] = 1'b1;
      end
    end
  end

  for (genvar step = 0; step < STEPS; step++) begin : g_ctrl_tap
    assign window_target_early[step] = window_ctrl_early[step].target;
    assign window_nrz[step] = window_ctrl[step].nrz;
    assign window_nrz_early[step] = window_ctrl_early[step].nrz;
  end

  assign window_end_nrz = window_ctrl[STEPS].nrz;
  assign window_end_margin = window_ctrl[STEPS].margin;

endmodule

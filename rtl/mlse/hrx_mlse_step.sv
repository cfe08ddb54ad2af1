// One trellis step of a Viterbi engine, one register stage.
// The branch metrics of the step's window position are formed one cycle ahead,
// from the sample as it passes the stage before, and registered, because the
// metrics and the add-compare-select do not fit one cycle together. The four
// add-compare-selects pick each state's predecessor and the survivors are
// exchanged by register. A survivor only holds the decided positions written
// so far, so warm-up steps keep none.
module hrx_mlse_step
  import hrx_pkg::*;
#(
    parameter int MLSE_BLOCK = 24,
    parameter int STEP = HRX_MLSE_WARMUP + MLSE_BLOCK - 1
) (
    input  logic                                                      clk,
    input  logic     [ HRX_STATES-1:0][  HRX_PM_W-1:0]                pm_in,
    // Warm-up steps read no survivor, and no step reads the unwritten tail
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [ HRX_STATES-1:0][MLSE_BLOCK-1:0][HRX_SYM_W-1:0] survivor_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hrx_y_t                                                    sample_early,
    input  hrx_tgt_t [HRX_TARGETS-1:0]                                target_early,
    input  logic                                                      live_early,
    input  logic                                                      nrz_early,
    input  logic                                                      nrz,
    output logic     [ HRX_STATES-1:0][  HRX_PM_W-1:0]                pm_out,
    output logic     [ HRX_STATES-1:0][MLSE_BLOCK-1:0][HRX_SYM_W-1:0] survivor_out
);

  localparam int POSITION = STEP - HRX_MLSE_WARMUP;
  localparam int KEPT = (POSITION < 0) ? 0 : (POSITION >= MLSE_BLOCK) ? MLSE_BLOCK : POSITION + 1;
  localparam bit WRITES = POSITION >= 0 && POSITION < MLSE_BLOCK;

  logic [HRX_STATES*HRX_STATES-1:0][HRX_BM_W-1:0] bm_early;
  logic [HRX_STATES*HRX_STATES-1:0][HRX_BM_W-1:0] bm;
  logic [HRX_STATES-1:0][HRX_PM_W-1:0] pm_next;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HRX_STATES-1:0][HRX_SYM_W-1:0] predecessor;
  /* verilator lint_on UNUSEDSIGNAL */

  hrx_mlse_bm u_bm (
      .sample(sample_early),
      .target(target_early),
      .live  (live_early),
      .nrz   (nrz_early),
      .bm    (bm_early)
  );

  always_ff @(posedge clk) begin
    bm <= bm_early;
  end

  hrx_mlse_acs u_acs (
      .pm         (pm_in),
      .bm         (bm),
      .nrz        (nrz),
      .pm_next    (pm_next),
      .predecessor(predecessor)
  );

  always_ff @(posedge clk) begin
    pm_out <= pm_next;
  end

  // Survivor exchange
  if (KEPT == 0) begin : g_no_survivor
    assign survivor_out = '0;

  end else begin : g_survivor
    logic [HRX_STATES-1:0][KEPT-1:0][HRX_SYM_W-1:0] survivor_next;
    logic [HRX_STATES-1:0][KEPT-1:0][HRX_SYM_W-1:0] survivor_q;

    always_comb begin
      for (int state = 0; state < HRX_STATES; state++) begin
        for (int n = 0; n < KEPT; n++) begin
          if (WRITES && n == POSITION) begin
            survivor_next[state][n] = HRX_SYM_W'(state);
          end else begin
            survivor_next[state][n] = survivor_in[predecessor[state]][n];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      survivor_q <= survivor_next;
    end

    for (genvar state = 0; state < HRX_STATES; state++) begin : g_state
      assign survivor_out[state] = (MLSE_BLOCK * HRX_SYM_W)'(survivor_q[state]);
    end
  end

endmodule

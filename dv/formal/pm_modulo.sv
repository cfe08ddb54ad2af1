// Formal harness: one trellis step against unwrapped path metrics
module hrx_mlse_pm_modulo
  import hrx_pkg::*;
(
    input logic                                               clk,
    input logic     [             HRX_PM_W-1:0]               base,
    input logic     [           HRX_STATES-1:0][  HRX_PM_W:0] offset,
    input logic     [HRX_STATES*HRX_STATES-1:0][HRX_BM_W-1:0] bm,
    input logic                                               nrz,
    input logic     [                      3:0]               check_branch,
    input hrx_y_t                                             sample,
    input hrx_tgt_t [          HRX_TARGETS-1:0]               target,
    input logic                                               live
);

  localparam int BM_MAX = (HRX_BM_DIST_MAX * HRX_BM_DIST_MAX) >> HRX_BM_SQ_SHIFT;
  localparam int UNWRAPPED_W = HRX_PM_W + 1;

  // Any metrics within BM_MAX of the smallest: a free base plus unwrapped
  // offsets, the smallest at zero
  logic [HRX_STATES-1:0][HRX_PM_W-1:0] pm;
  logic [HRX_STATES-1:0][HRX_PM_W-1:0] pm_next;
  logic [HRX_STATES-1:0][HRX_SYM_W-1:0] predecessor;
  logic [HRX_STATES*HRX_STATES-1:0][HRX_BM_W-1:0] bm_real;

  always_comb begin
    for (int state = 0; state < HRX_STATES; state++) begin
      pm[state] = base + HRX_PM_W'(offset[state]);
    end
  end

  hrx_mlse_acs u_acs (
      .pm(pm),
      .bm(bm),
      .nrz(nrz),
      .pm_next(pm_next),
      .predecessor(predecessor)
  );

  hrx_mlse_bm u_bm (
      .sample(sample),
      .target(target),
      .live(live),
      .nrz(nrz),
      .bm(bm_real)
  );

  // One state is checked per cycle, in turn from 0
  logic [HRX_SYM_W-1:0] check_state = '0;

  always_ff @(posedge clk) begin
    check_state <= check_state + 1'b1;
  end

  // Unwrapped candidates and the one each state chose
  logic [HRX_STATES-1:0][HRX_STATES-1:0][UNWRAPPED_W-1:0] candidate;
  logic [HRX_STATES-1:0][UNWRAPPED_W-1:0] chosen;

  always_comb begin
    for (int state = 0; state < HRX_STATES; state++) begin
      for (int previous = 0; previous < HRX_STATES; previous++) begin
        candidate[state][previous] = offset[previous] + UNWRAPPED_W'(bm[HRX_STATES*state+previous]);
      end
      chosen[state] = candidate[state][predecessor[state]];
    end
  end

  // The step holds no state here, so the spread bound is proved as a
  // one-step invariant: metrics inside the bound before the step give metrics
  // inside it after. The solvers take one state at a time far faster than all
  // four at once, so each cycle checks the state of a counter, and a run of
  // four cycles covers every state.
  always_comb begin
    for (int branch = 0; branch < HRX_STATES * HRX_STATES; branch++) begin
      assume (bm[branch] <= HRX_BM_W'(BM_MAX));
    end
    for (int state = 0; state < HRX_STATES; state++) begin
      assume (offset[state] <= UNWRAPPED_W'(BM_MAX));
    end
    assume (offset[0] == '0 || offset[1] == '0 || offset[2] == '0 || offset[3] == '0);

    // The tournament picks a state taken into account whose unwrapped
    // candidate is below every earlier one and not above any later one, the
    // true minimum with the lowest state on ties
    assert (!(nrz && (predecessor[check_state] == 1 || predecessor[check_state] == 2)));
    for (int previous = 0; previous < HRX_STATES; previous++) begin
      if (!(nrz && (previous == 1 || previous == 2))) begin
        if (previous < int'(predecessor[check_state])) begin
          assert (candidate[check_state][previous] > chosen[check_state]);
        end else begin
          assert (candidate[check_state][previous] >= chosen[check_state]);
        end

        // Spread bound after the step. The new metric is at most BM_MAX above
        // every old metric taken into account, and at least the old one it
        // came from, so no two new metrics lie more than BM_MAX apart.
        assert (chosen[check_state] <= UNWRAPPED_W'(offset[previous]) + UNWRAPPED_W'(BM_MAX));
      end
    end

    // The new metric is that candidate modulo the metric width
    assert (pm_next[check_state] == base + HRX_PM_W'(chosen[check_state]));

    // The real branch-metric block never passes BM_MAX
    assert (bm_real[check_branch] <= HRX_BM_W'(BM_MAX));
  end

endmodule

// Add-compare-select of one trellis step over the four states
module hrx_mlse_acs
  import hrx_pkg::*;
(
    input  logic [           HRX_STATES-1:0][ HRX_PM_W-1:0] pm,
    input  logic [HRX_STATES*HRX_STATES-1:0][ HRX_BM_W-1:0] bm,
    input  logic                                            nrz,
    output logic [           HRX_STATES-1:0][ HRX_PM_W-1:0] pm_next,
    output logic [           HRX_STATES-1:0][HRX_SYM_W-1:0] predecessor
);

  for (genvar state = 0; state < HRX_STATES; state++) begin : g_state
    logic [HRX_STATES-1:0][HRX_PM_W-1:0] candidate;

    for (genvar previous = 0; previous < HRX_STATES; previous++) begin : g_candidate
      assign candidate[previous] = pm[previous] + HRX_PM_W'(bm[HRX_STATES*state+previous]);
    end

    hrx_mlse_argmin u_select (
        .value  (candidate),
        .nrz    (nrz),
        .index  (predecessor[state]),
        .minimum(pm_next[state])
    );
  end

endmodule

// Error of one early decision against its branch target
module hrx_lvl_error
  import hrx_pkg::*;
(
    input  hrx_y_t                        sample,
    input  logic        [  HRX_SYM_W-1:0] sym,
    input  logic        [  HRX_SYM_W-1:0] prev,
    input  hrx_tgt_t    [HRX_TARGETS-1:0] target,
    input  logic        [            7:0] err_mag,
    output logic signed [  HRX_ERR_W-1:0] err,
    output logic                          exceeds,
    output logic        [            1:0] sign
);
  /*verilator no_inline_module*/

  logic signed [HRX_ERR_W-1:0] bound;

  assign bound = HRX_ERR_W'({err_mag, {HRX_TGT_FRAC{1'b0}}});

  assign err = HRX_ERR_W'(hrx_tgt_t'({sample, {HRX_TGT_FRAC{1'b0}}})) -
      HRX_ERR_W'(target[{sym, prev}]);

  assign exceeds = (err > bound) || (err < -bound);

  // Sign as a 2-bit term: +1, -1 or 0
  always_comb begin
    if (err > 0) begin
      sign = 2'b01;
    end else if (err < 0) begin
      sign = 2'b11;
    end else begin
      sign = 2'b00;
    end
  end

endmodule

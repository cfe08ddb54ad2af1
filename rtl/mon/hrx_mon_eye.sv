// Eye-scan counts: a second slicer with thresholds moved by the level offset
// runs beside the early decisions, and we count the symbols on which the two
// disagree in the blocks of the eye-scan bursts. The totals are published
// when the delayed done event passes the accumulators.
module hrx_mon_eye
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  hrx_dec_t     [SYMBOLS-1:0] mlse_pd_dec_s4,
    input  hrx_y_t       [SYMBOLS-1:0] mlse_lvl_y_s4,
    // Only the thresholds are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrx_lvl_tbl_t               lvl_csr_tbl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hrx_y_t                     mon_eye_offset_s4,
    input  logic                       mon_eye_count_s4,
    input  logic                       mon_eye_scan_s4,
    input  logic                       mon_eye_done_s4,
    output logic         [       31:0] eye_csr_errors,
    output logic         [       31:0] eye_csr_symbols,
    output logic                       eye_csr_done
);

  localparam int HYPOTHESES = 1 << HRX_SYM_W;
  localparam int LEVEL_THRESHOLDS = HRX_THRESHOLDS / HYPOTHESES;
  localparam int COMPARE_W = HRX_TGT_W + 2;
  localparam int COUNT_W = $clog2(SYMBOLS + 1);
  localparam int TAG_DELAY = 3;

  typedef struct packed {
    logic count;
    logic scan;
    logic done;
  } eye_tag_t;

  logic signed [COMPARE_W-1:0] moved[HRX_THRESHOLDS];
  logic [HRX_SYM_W-1:0] last_sym_q;
  logic [SYMBOLS-1:0][0:0] error_s5;
  logic [COUNT_W-1:0] block_errors;
  eye_tag_t [TAG_DELAY-1:0] tag_q;
  eye_tag_t tag;
  logic [31:0] error_acc_q;
  logic [31:0] symbol_acc_q;
  logic [32:0] error_total;
  logic [32:0] symbol_total;

  // Moved thresholds
  always_comb begin
    for (int i = 0; i < HRX_THRESHOLDS; i++) begin
      moved[i] = COMPARE_W'(lvl_csr_tbl.thr[i]) + (COMPARE_W'(mon_eye_offset_s4) <<< HRX_TGT_FRAC);
    end
  end

  // Second slicer against the early decisions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_sym_q <= '0;
    end else begin
      last_sym_q <= mlse_pd_dec_s4[SYMBOLS-1].sym;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_s5 <= '0;
    end else begin
      for (int k = 0; k < SYMBOLS; k++) begin
        logic [HRX_SYM_W-1:0] previous;
        logic [HRX_SYM_W-1:0] level;
        logic signed [COMPARE_W-1:0] scaled;
        previous = (k == 0) ? last_sym_q : mlse_pd_dec_s4[(k+SYMBOLS-1)%SYMBOLS].sym;
        scaled = COMPARE_W'(mlse_lvl_y_s4[k]) <<< HRX_TGT_FRAC;
        level = '0;
        for (int j = 0; j < LEVEL_THRESHOLDS; j++) begin
          level = level + HRX_SYM_W'(scaled >= moved[LEVEL_THRESHOLDS*previous+j]);
        end
        error_s5[k] <= level != mlse_pd_dec_s4[k].sym;
      end
    end
  end

  hrx_mon_sum_tree #(
      .COUNT(SYMBOLS),
      .IN_W (1),
      .OUT_W(COUNT_W)
  ) u_error_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .value(error_s5),
      .sum  (block_errors)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q <= {
        tag_q[TAG_DELAY-2:0], eye_tag_t'{mon_eye_count_s4, mon_eye_scan_s4, mon_eye_done_s4}
      };
    end
  end

  assign tag = tag_q[TAG_DELAY-1];

  // Scan accumulators
  assign error_total = {1'b0, error_acc_q} + 33'(block_errors);
  assign symbol_total = {1'b0, symbol_acc_q} + 33'(SYMBOLS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_acc_q  <= '0;
      symbol_acc_q <= '0;
    end else if (!tag.scan) begin
      error_acc_q  <= '0;
      symbol_acc_q <= '0;
    end else if (tag.count) begin
      error_acc_q  <= error_total[32] ? '1 : error_total[31:0];
      symbol_acc_q <= symbol_total[32] ? '1 : symbol_total[31:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_csr_errors  <= '0;
      eye_csr_symbols <= '0;
    end else if (tag.done) begin
      eye_csr_errors  <= error_acc_q;
      eye_csr_symbols <= symbol_acc_q;
    end
  end

  assign eye_csr_done = tag.done;

endmodule

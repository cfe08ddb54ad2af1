// PRBS7, PRBS15 and PRBS31 checker on the block at the PCS port.
// While unlocked we test the received bits against the recurrence and seed
// the history from them. A block is tested only once the history holds at
// least as many received bits as the polynomial is long, so a gap or a reset
// never leaves stale bits in the test. Once locked, the expected bits run
// free from the history, so one wrong bit counts once. Every expected bit is
// a parity of history bits with masks built at elaboration, which keeps XOR
// chains out of the block.
module hrx_mon_prbs
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  hrx_dec_t  [            SYMBOLS-1:0] mlse_out_dec_s56,
    input  logic      [          2*SYMBOLS-1:0] pcs_data,
    input  logic                                pcs_valid,
    input  hrx_prbs_e                           mon_prbs_pattern_s60,
    input  logic                                mon_prbs_raw_s60,
    input  logic                                mon_prbs_nrz_s60,
    input  logic                                mon_prbs_restart_s60,
    output logic                                prbs_cnt_locked,
    output logic      [$clog2(2*SYMBOLS+1)-1:0] prbs_cnt_errors,
    output logic      [$clog2(2*SYMBOLS+1)-1:0] prbs_cnt_bits
);

  localparam int BITS = 2 * SYMBOLS;
  localparam int HIST_W = 31;
  localparam int KNOWN_W = $clog2(HIST_W + 1);
  localparam int NRZ_KNOWN = SYMBOLS < HIST_W ? SYMBOLS : HIST_W;
  localparam int PAM4_KNOWN = BITS < HIST_W ? BITS : HIST_W;
  localparam int COUNT_W = $clog2(BITS + 1);
  localparam int RAW_DELAY = 4;

  typedef logic [BITS-1:0][HIST_W:0] prbs_mask_t;

  // Expected bit n of a block as a parity of the history, with bit HIST_W
  // standing for the polarity
  function automatic prbs_mask_t prbs_masks(input int tap_a, input int tap_b);
    logic [BITS+HIST_W-1:0][HIST_W:0] chain;
    prbs_mask_t result;
    for (int i = 0; i < HIST_W; i++) begin
      chain[i] = (HIST_W + 1)'(1) << (HIST_W - 1 - i);
    end
    for (int i = HIST_W; i < BITS + HIST_W; i++) begin
      chain[i] = chain[i-tap_a] ^ chain[i-tap_b] ^ ((HIST_W + 1)'(1) << HIST_W);
    end
    for (int n = 0; n < BITS; n++) begin
      result[n] = chain[n+HIST_W];
    end
    return result;
  endfunction

  localparam prbs_mask_t MASK_7 = prbs_masks(6, 7);
  localparam prbs_mask_t MASK_15 = prbs_masks(14, 15);
  localparam prbs_mask_t MASK_31 = prbs_masks(28, 31);

  logic [RAW_DELAY-1:0][SYMBOLS-1:0][HRX_SYM_W-1:0] raw_sym_q;
  logic [BITS-1:0] received;
  logic [BITS-1:0] expected;
  logic [BITS-1:0] mismatch;
  logic [BITS-1:0] in_block;
  logic [BITS-1:0][0:0] error_bits;
  logic [HIST_W-1:0] hist_q;
  logic [HIST_W-1:0] hist_received;
  logic [HIST_W-1:0] hist_expected;
  logic inv_q;
  logic [KNOWN_W-1:0] hist_known_q;
  logic [KNOWN_W-1:0] block_known;
  logic [KNOWN_W:0] known_sum;
  logic [KNOWN_W-1:0] known_next;
  logic [KNOWN_W-1:0] pattern_length;
  logic block_ok;
  logic checked;
  logic [1:0] checked_q;
  logic [1:0] nrz_q;
  logic [COUNT_W-1:0] block_bits;
  logic [COUNT_W-1:0] error_sum;
  logic lose_lock;
  logic all_equal;
  logic [BITS+HIST_W-1:0] extended;
  logic [BITS+HIST_W-1:0] expected_extended;

  // Raw symbols, aligned with the PCS port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_sym_q <= '0;
    end else begin
      for (int n = 0; n < SYMBOLS; n++) begin
        raw_sym_q[0][n] <= mlse_out_dec_s56[n].sym;
      end
      for (int d = 1; d < RAW_DELAY; d++) begin
        raw_sym_q[d] <= raw_sym_q[d-1];
      end
    end
  end

  // Bit stream of the block
  always_comb begin
    received = pcs_data;
    if (mon_prbs_raw_s60 && !mon_prbs_nrz_s60) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        received[2*n]   = raw_sym_q[RAW_DELAY-1][n][1];
        received[2*n+1] = raw_sym_q[RAW_DELAY-1][n][0];
      end
    end
    for (int n = 0; n < BITS; n++) begin
      in_block[n] = !mon_prbs_nrz_s60 || n < SYMBOLS;
    end
  end

  // Self-synchronizing test and free-running expected bits
  always_comb begin
    for (int j = 0; j < HIST_W; j++) begin
      extended[HIST_W-1-j] = hist_q[j];
    end
    extended[BITS+HIST_W-1:HIST_W] = received;
    expected_extended = {expected, extended[HIST_W-1:0]};
  end

  always_comb begin
    logic [HIST_W:0] mask;
    for (int n = 0; n < BITS; n++) begin
      unique case (mon_prbs_pattern_s60)
        HRX_PRBS_7: begin
          mask = MASK_7[n];
          mismatch[n] = received[n] ^ extended[HIST_W+n-6] ^ extended[HIST_W+n-7];
        end
        HRX_PRBS_15: begin
          mask = MASK_15[n];
          mismatch[n] = received[n] ^ extended[HIST_W+n-14] ^ extended[HIST_W+n-15];
        end
        default: begin
          mask = MASK_31[n];
          mismatch[n] = received[n] ^ extended[HIST_W+n-28] ^ extended[HIST_W+n-31];
        end
      endcase
      expected[n] = ^({inv_q, hist_q} & mask);
    end
  end

  always_comb begin
    logic any_one;
    logic any_zero;
    any_one  = 1'b0;
    any_zero = 1'b0;
    for (int n = 0; n < BITS; n++) begin
      any_one  = any_one | (in_block[n] & mismatch[n]);
      any_zero = any_zero | (in_block[n] & ~mismatch[n]);
    end
    all_equal = !(any_one && any_zero);
  end

  // History after the block, which reaches into the old history when a block
  // is shorter than 31 bits (NRZ below 31 symbols)
  always_comb begin
    for (int j = 0; j < HIST_W; j++) begin
      hist_received[j] = mon_prbs_nrz_s60 ? extended[HIST_W+SYMBOLS-1-j] :
          extended[HIST_W+BITS-1-j];
      hist_expected[j] = mon_prbs_nrz_s60 ? expected_extended[HIST_W+SYMBOLS-1-j] :
          expected_extended[HIST_W+BITS-1-j];
    end
  end

  // Received bits known in the history
  always_comb begin
    unique case (mon_prbs_pattern_s60)
      HRX_PRBS_7:  pattern_length = KNOWN_W'(7);
      HRX_PRBS_15: pattern_length = KNOWN_W'(15);
      default:     pattern_length = KNOWN_W'(31);
    endcase
  end

  assign block_known = mon_prbs_nrz_s60 ? KNOWN_W'(NRZ_KNOWN) : KNOWN_W'(PAM4_KNOWN);
  assign known_sum = {1'b0, hist_known_q} + {1'b0, block_known};
  assign known_next = known_sum > (KNOWN_W + 1)'(HIST_W) ? KNOWN_W'(HIST_W) : known_sum[KNOWN_W-1:0];

  // Lock state
  assign block_ok  = pcs_valid && mon_prbs_pattern_s60 != HRX_PRBS_OFF && !mon_prbs_restart_s60;
  assign checked   = block_ok && prbs_cnt_locked;
  assign lose_lock = checked_q[1] && ({error_sum, 3'b000} > (COUNT_W + 3)'(block_bits));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_cnt_locked <= 1'b0;
      hist_known_q <= '0;
      inv_q <= 1'b0;
      hist_q <= '0;
    end else if (!block_ok) begin
      prbs_cnt_locked <= 1'b0;
      hist_known_q <= '0;
    end else if (lose_lock) begin
      prbs_cnt_locked <= 1'b0;
      hist_known_q <= block_known;
      hist_q <= hist_received;
    end else if (!prbs_cnt_locked) begin
      if (hist_known_q >= pattern_length && all_equal) begin
        prbs_cnt_locked <= 1'b1;
        inv_q <= mismatch[0];
      end
      hist_known_q <= known_next;
      hist_q <= hist_received;
    end else begin
      hist_q <= hist_expected;
    end
  end

  // Error and bit counts, two cycles after the block
  for (genvar n = 0; n < BITS; n++) begin : g_error
    assign error_bits[n] = checked && in_block[n] && (received[n] ^ expected[n]);
  end

  hrx_mon_sum_tree #(
      .COUNT(BITS),
      .IN_W (1),
      .OUT_W(COUNT_W)
  ) u_error_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .value(error_bits),
      .sum  (error_sum)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_q <= '0;
      nrz_q <= '0;
    end else begin
      checked_q <= {checked_q[0], checked};
      nrz_q <= {nrz_q[0], mon_prbs_nrz_s60};
    end
  end

  assign block_bits = nrz_q[1] ? COUNT_W'(SYMBOLS) : COUNT_W'(BITS);
  assign prbs_cnt_errors = error_sum;
  assign prbs_cnt_bits = checked_q[1] ? block_bits : '0;

endmodule

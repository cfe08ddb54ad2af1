// SNR estimate from the error energy of whole windows of qualified blocks.
// Squares of the s5 errors go through the sum tree into a window accumulator.
// A closed window becomes num = D^2 * SYMBOLS * n and den = K * E, and the
// estimate is the difference of their table logarithms in 8.8 dB. The open
// window is dropped whenever the lane is out of lock, so a window never spans
// a restart.
module hrx_mon_snr
  import hrx_pkg::*;
  import hrx_mon_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic         [  SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5,
    input  logic                                        mon_snr_take_s5,
    input  logic                                        mon_snr_restart_s5,
    input  logic         [          3:0]                mon_snr_window_s5,
    input  logic                                        mon_snr_nrz_s5,
    // Only the targets are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrx_lvl_tbl_t                                lvl_csr_tbl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [HRX_SNR_W-1:0]                snr_csr_value
);

  localparam int SQUARE_W = 2 * HRX_ERR_W - 1;
  localparam int BLOCK_W = SQUARE_W + $clog2(SYMBOLS + 1);
  localparam int ENERGY_W = 48;
  localparam int BLOCKS_W = 16;
  localparam int SPACING_W = HRX_TGT_W + 4;
  localparam int LOG_W = 64;
  localparam int DB_W = 17;
  localparam int TAG_DELAY = 3;

  typedef struct packed {
    logic take;
    logic restart;
    logic [3:0] window;
    logic nrz;
  } snr_tag_t;

  typedef struct packed {
    logic [ENERGY_W-1:0] energy;
    logic [BLOCKS_W-1:0] blocks;
    logic signed [SPACING_W-1:0] spacing;
    logic nrz;
  } snr_window_t;

  typedef struct packed {
    logic [LOG_W-1:0] num;
    logic [LOG_W-1:0] den;
    logic positive;
    logic quiet;
  } snr_ratio_t;

  typedef struct packed {
    logic [5:0] num_position;
    logic [7:0] num_mantissa;
    logic [5:0] den_position;
    logic [7:0] den_mantissa;
    logic positive;
    logic quiet;
  } snr_float_t;

  typedef struct packed {
    logic [DB_W-1:0] num_db;
    logic [DB_W-1:0] den_db;
    logic positive;
    logic quiet;
  } snr_db_t;

  logic signed [SQUARE_W-1:0] error_wide[SYMBOLS];
  logic [SYMBOLS-1:0][SQUARE_W-1:0] square_s6;
  logic signed [2*SPACING_W-1:0] spacing_wide;
  logic [2*SPACING_W+BLOCKS_W+8-1:0] product;
  logic [BLOCK_W-1:0] block_energy;
  snr_tag_t [TAG_DELAY-1:0] tag_q;
  snr_tag_t tag;
  logic [ENERGY_W-1:0] energy_q;
  logic [BLOCKS_W-1:0] blocks_q;
  logic [ENERGY_W-1:0] energy_sum;
  logic close_window;
  logic signed [SPACING_W-1:0] spacing;
  logic [4:0] close_q;
  snr_window_t window_q;
  logic [2*SPACING_W-1:0] spacing_square_q;
  logic [BLOCKS_W+8-1:0] symbols_q;
  logic [LOG_W-1:0] den_q;
  logic positive_q;
  logic quiet_q;
  snr_ratio_t ratio_q;
  snr_float_t float_q;
  snr_float_t float_d;
  snr_db_t db_q;
  logic [15:0] num_position_db;
  logic [15:0] num_mantissa_db;
  logic [15:0] den_position_db;
  logic [15:0] den_mantissa_db;
  logic signed [DB_W:0] difference;

  // Squares
  always_comb begin
    for (int k = 0; k < SYMBOLS; k++) begin
      error_wide[k] = SQUARE_W'($signed(lvl_adapt_err_s5[k]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_s6 <= '0;
    end else begin
      for (int k = 0; k < SYMBOLS; k++) begin
        square_s6[k] <= SQUARE_W'(error_wide[k] * error_wide[k]);
      end
    end
  end

  hrx_mon_sum_tree #(
      .COUNT(SYMBOLS),
      .IN_W (SQUARE_W),
      .OUT_W(BLOCK_W)
  ) u_energy_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .value(square_s6),
      .sum  (block_energy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q <= {
        tag_q[TAG_DELAY-2:0],
        snr_tag_t'{mon_snr_take_s5, mon_snr_restart_s5, mon_snr_window_s5, mon_snr_nrz_s5}
      };
    end
  end

  assign tag = tag_q[TAG_DELAY-1];

  // Window accumulator
  assign energy_sum = energy_q + ENERGY_W'(block_energy);
  assign close_window = tag.take && ({1'b0, blocks_q} + 1'b1) >= ((BLOCKS_W + 1)'(1) << tag.window);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_q <= '0;
      blocks_q <= '0;
    end else if (tag.restart) begin
      energy_q <= '0;
      blocks_q <= '0;
    end else if (tag.take) begin
      energy_q <= close_window ? '0 : energy_sum;
      blocks_q <= close_window ? '0 : blocks_q + 1'b1;
    end
  end

  // Level spacing from the live table
  always_comb begin
    spacing = '0;
    for (int p = 0; p < 4; p++) begin
      spacing = spacing + SPACING_W'(lvl_csr_tbl.target[12+p]) - SPACING_W'(lvl_csr_tbl.target[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= '0;
    end else begin
      close_q <= {close_q[3:0], close_window};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (close_window) begin
      window_q.energy <= energy_sum;
      window_q.blocks <= blocks_q + 1'b1;
      window_q.spacing <= spacing;
      window_q.nrz <= tag.nrz;
    end
  end

  // Products
  assign spacing_wide = (2 * SPACING_W)'(window_q.spacing);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing_square_q <= '0;
      symbols_q <= '0;
      den_q <= '0;
      positive_q <= 1'b0;
      quiet_q <= 1'b0;
    end else if (close_q[0]) begin
      spacing_square_q <= spacing_wide * spacing_wide;
      symbols_q <= (BLOCKS_W + 8)'(window_q.blocks * SYMBOLS);
      den_q <= window_q.nrz ? LOG_W'(window_q.energy) << 6 :
          (LOG_W'(window_q.energy) << 9) + (LOG_W'(window_q.energy) << 6);
      positive_q <= window_q.spacing > 0;
      quiet_q <= window_q.energy == '0;
    end
  end

  assign product = spacing_square_q * symbols_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_q <= '0;
    end else if (close_q[1]) begin
      ratio_q.num <= LOG_W'(product);
      ratio_q.den <= den_q;
      ratio_q.positive <= positive_q;
      ratio_q.quiet <= quiet_q;
    end
  end

  // Leading one and the eight bits after it
  function automatic logic [13:0] log_split(input logic [LOG_W-1:0] value);
    logic [5:0] position;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LOG_W-1:0] normal;
    /* verilator lint_on UNUSEDSIGNAL */
    position = '0;
    for (int b = 0; b < LOG_W; b++) begin
      if (value[b]) position = 6'(b);
    end
    normal = value << (LOG_W - 1 - int'(position));
    return {position, normal[LOG_W-2-:8]};
  endfunction

  always_comb begin
    float_d.positive = ratio_q.positive;
    float_d.quiet = ratio_q.quiet;
    {float_d.num_position, float_d.num_mantissa} = log_split(ratio_q.num);
    {float_d.den_position, float_d.den_mantissa} = log_split(ratio_q.den);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      float_q <= '0;
    end else if (close_q[2]) begin
      float_q <= float_d;
    end
  end

  // Table logarithms
  hrx_mon_log_table u_num_table (
      .position(float_q.num_position),
      .mantissa(float_q.num_mantissa),
      .position_db(num_position_db),
      .mantissa_db(num_mantissa_db)
  );

  hrx_mon_log_table u_den_table (
      .position(float_q.den_position),
      .mantissa(float_q.den_mantissa),
      .position_db(den_position_db),
      .mantissa_db(den_mantissa_db)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_q <= '0;
    end else if (close_q[3]) begin
      db_q.num_db <= DB_W'(num_position_db) + DB_W'(num_mantissa_db);
      db_q.den_db <= DB_W'(den_position_db) + DB_W'(den_mantissa_db);
      db_q.positive <= float_q.positive;
      db_q.quiet <= float_q.quiet;
    end
  end

  // Difference and clamp
  assign difference = $signed({1'b0, db_q.num_db}) - $signed({1'b0, db_q.den_db});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_csr_value <= '0;
    end else if (close_q[4]) begin
      if (!db_q.positive) begin
        snr_csr_value <= 16'h8000;
      end else if (db_q.quiet || difference > 18'sd32767) begin
        snr_csr_value <= 16'h7FFF;
      end else if (difference < -18'sd32768) begin
        snr_csr_value <= 16'h8000;
      end else begin
        snr_csr_value <= difference[15:0];
      end
    end
  end

endmodule

// Per-level histograms of the FFE output in four single-port RAMs.
// Every second cycle we take one symbol of the block at s4, read its bin in
// the even cycle and write the incremented count in the odd one, so the RAMs
// never need forwarding. A pending APB read takes the even slot instead of the
// sample, and a 256-cycle sweep zeroes all four RAMs after reset and on request.
module hrx_mon_hist
  import hrx_pkg::*;
  import hrx_mon_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  hrx_dec_t [         SYMBOLS-1:0] mlse_pd_dec_s4,
    input  hrx_y_t   [         SYMBOLS-1:0] mlse_lvl_y_s4,
    input  logic                            mon_hist_take_s4,
    input  logic                            csr_hist_clear,
    input  logic                            csr_hist_addr_write,
    input  logic     [ HRX_HIST_ADDR_W-1:0] csr_hist_addr,
    input  logic                            csr_hist_read,
    output logic                            hist_csr_valid,
    output logic     [HRX_HIST_COUNT_W-1:0] hist_csr_data,
    output logic                            hist_csr_clearing,
    output logic     [ HRX_HIST_ADDR_W-1:0] hist_csr_addr
);

  localparam int LEVELS = 1 << HRX_SYM_W;
  localparam int BINS = 1 << HRX_HIST_BIN_W;
  localparam int POINTER_W = $clog2(SYMBOLS);

  typedef struct packed {
    logic live;
    logic [HRX_SYM_W-1:0] level;
    logic [HRX_HIST_BIN_W-1:0] bin;
  } hist_sample_t;

  logic phase_q;
  logic [POINTER_W-1:0] pointer_q;
  hist_sample_t sample_s5;
  logic sweep_q;
  logic [HRX_HIST_BIN_W-1:0] sweep_bin_q;
  logic read_pending_q;
  logic read_any;
  logic read_slot;
  logic apb_read;
  logic sample_read;
  logic sample_read_q;
  logic sample_write;
  logic [HRX_SYM_W-1:0] addr_level;

  logic [LEVELS-1:0] ram_enable;
  logic [LEVELS-1:0] ram_write;
  logic [LEVELS-1:0][HRX_HIST_BIN_W-1:0] ram_addr;
  logic [LEVELS-1:0][HRX_HIST_COUNT_W-1:0] ram_write_data;
  logic [LEVELS-1:0][HRX_HIST_COUNT_W-1:0] ram_read_data;

  // Slot phase and sample pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= ~phase_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (phase_q) begin
      pointer_q <= (int'(pointer_q) == SYMBOLS - 1) ? '0 : pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s5 <= '0;
    end else if (phase_q) begin
      sample_s5.live <= mon_hist_take_s4;
      sample_s5.level <= mlse_pd_dec_s4[pointer_q].sym;
      sample_s5.bin <= {
        ~mlse_lvl_y_s4[pointer_q][HRX_Y_W-1], mlse_lvl_y_s4[pointer_q][HRX_Y_W-2:0]
      };
    end
  end

  // Clear sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b1;
      sweep_bin_q <= '0;
    end else if (csr_hist_clear) begin
      sweep_q <= 1'b1;
      sweep_bin_q <= '0;
    end else if (sweep_q) begin
      sweep_q <= ~&sweep_bin_q;
      sweep_bin_q <= sweep_bin_q + 1'b1;
    end
  end

  // Slot arbitration
  assign read_slot = ~phase_q & ~sweep_q;
  assign read_any = csr_hist_read | read_pending_q;
  assign apb_read = read_slot & read_any;
  assign sample_read = read_slot & ~read_any & sample_s5.live;
  assign sample_write = phase_q & ~sweep_q & sample_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else if (read_any) begin
      read_pending_q <= ~apb_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_read_q <= 1'b0;
    end else begin
      sample_read_q <= sample_read;
    end
  end

  // Histogram address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_csr_addr <= '0;
    end else if (csr_hist_addr_write) begin
      hist_csr_addr <= csr_hist_addr;
    end
  end

  assign addr_level = hist_csr_addr[HRX_HIST_ADDR_W-1:HRX_HIST_BIN_W];

  // RAM ports
  for (genvar level = 0; level < LEVELS; level++) begin : g_ram
    logic sample_here;

    assign sample_here = sample_s5.level == HRX_SYM_W'(level);

    always_comb begin
      ram_enable[level] = 1'b0;
      ram_write[level] = 1'b0;
      ram_addr[level] = sample_s5.bin;
      ram_write_data[level] = '0;
      if (sweep_q) begin
        ram_enable[level] = 1'b1;
        ram_write[level]  = 1'b1;
        ram_addr[level]   = sweep_bin_q;
      end else if (apb_read) begin
        ram_enable[level] = addr_level == HRX_SYM_W'(level);
        ram_addr[level]   = hist_csr_addr[HRX_HIST_BIN_W-1:0];
      end else if (sample_read) begin
        ram_enable[level] = sample_here;
      end else if (sample_write) begin
        ram_enable[level] = sample_here;
        ram_write[level] = 1'b1;
        ram_write_data[level] = (&ram_read_data[level]) ? ram_read_data[level] :
            ram_read_data[level] + 1'b1;
      end
    end

    hrx_ram_sp #(
        .DEPTH(BINS),
        .WIDTH(HRX_HIST_COUNT_W)
    ) u_ram (
        .clk(clk),
        .enable(ram_enable[level]),
        .write(ram_write[level]),
        .addr(ram_addr[level]),
        .write_data(ram_write_data[level]),
        .read_data(ram_read_data[level])
    );
  end

  // Read answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_csr_valid <= 1'b0;
    end else begin
      hist_csr_valid <= apb_read;
    end
  end

  assign hist_csr_data = hist_csr_valid ? ram_read_data[addr_level] : '0;
  assign hist_csr_clearing = sweep_q;

endmodule

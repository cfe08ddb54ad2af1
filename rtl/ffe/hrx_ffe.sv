// 24-tap FFE, one hrx_ffe_slice per output symbol.
// Each slice sees the 24 newest samples up to its own position, taken from the
// block at s1 and a 23-sample history of earlier blocks, so output symbol n is
// the equalized value of sample n - m without an extra cycle. The main tap and
// first precursor come from our epoch-tracked configuration copy and the other
// taps from a two-copy coefficient bank that swaps only between blocks. The
// tap word of a block is selected while the block is at s0 and registered in
// one copy per group of slices. The bank reloads its start taps on a commit
// that asks for it and in every cycle of the sequencer's reload, on the same
// edges as hrx_adapt.
module hrx_ffe
  import hrx_pkg::*;
#(
    parameter int SYMBOLS   = 144,
    parameter int TAP_GROUP = 12
) (
    input logic clk,
    input logic rst_n,
    input hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1,
    input hrx_side_t tiadc_ffe_side_s1,
    input logic top_ffe_epoch_s0,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] adapt_ffe_bank,
    input logic adapt_ffe_swap,
    input logic seq_lane_reload,
    output hrx_y_t [SYMBOLS-1:0] ffe_mlse_y_s3,
    output hrx_side_t ffe_mlse_side_s2,
    output hrx_side_t ffe_mlse_side_s3,
    output hrx_tap_t [HRX_FFE_TAPS-1:0] ffe_csr_taps
);

  localparam int History = HRX_FFE_TAPS - 1;
  localparam int Groups = (SYMBOLS + TAP_GROUP - 1) / TAP_GROUP;

  typedef hrx_tap_t [HRX_FFE_TAPS-1:0] taps_t;

  typedef struct packed {
    logic [HRX_FFE_POS_W-1:0] main_pos;
    hrx_tap_t main_tap;
    hrx_tap_t pre1_tap;
  } ffe_ctl_t;

  localparam ffe_ctl_t CtlDefault = '{
      main_pos: HRX_CFG_DEFAULT.ffe.main_pos,
      main_tap: HRX_CFG_DEFAULT.ffe.main_tap,
      pre1_tap: HRX_CFG_DEFAULT.ffe.pre1_tap
  };

  function automatic taps_t place_taps(input taps_t bank, input ffe_ctl_t ctl);
    taps_t taps;
    for (int j = 0; j < HRX_FFE_TAPS; j++) begin
      if (HRX_FFE_POS_W'(j) == ctl.main_pos) begin
        taps[j] = ctl.main_tap;
      end else if (HRX_FFE_POS_W'(j + 1) == ctl.main_pos) begin
        taps[j] = ctl.pre1_tap;
      end else begin
        taps[j] = bank[j];
      end
    end
    return taps;
  endfunction

  // Configuration copy
  ffe_ctl_t csr_ctl;
  ffe_ctl_t ctl_local;
  logic [HRX_FFE_POS_W-1:0] main_pos_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  logic ctl_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ctl_load;

  assign csr_ctl = '{
          main_pos: csr_lane_cfg.ffe.main_pos,
          main_tap: csr_lane_cfg.ffe.main_tap,
          pre1_tap: csr_lane_cfg.ffe.pre1_tap
      };

  hrx_cfg_copy #(
      .CFG_T(ffe_ctl_t),
      .RESET_VALUE(CtlDefault)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(tiadc_ffe_side_s1.epoch),
      .cfg_active(csr_ctl),
      .cfg_local(ctl_local),
      .cfg_epoch(ctl_epoch),
      .cfg_load(ctl_load)
  );

  // A block that opens a new epoch moves its marker by the live main
  // position, since the copy loads only at the end of that cycle.
  assign main_pos_s1 = ctl_load ? csr_ctl.main_pos : ctl_local.main_pos;

  // Coefficient bank
  taps_t bank_active;
  taps_t bank_staged;
  logic  bank_pending;
  logic  bank_active_en;
  logic  bank_staged_en;
  taps_t bank_active_next;
  taps_t bank_staged_next;

  // Bank reload on a restart, with adaptation off, or on new start taps
  typedef struct packed {
    hrx_mode_e mode;
    logic [HRX_FFE_POS_W-1:0] main_pos;
    taps_t tap;
  } bank_cfg_t;

  localparam bank_cfg_t BankCfgDefault = '{
      mode: HRX_CFG_DEFAULT.lane.mode,
      main_pos: HRX_CFG_DEFAULT.ffe.main_pos,
      tap: hrx_ffe_start_taps(HRX_CFG_DEFAULT)
  };

  bank_cfg_t bank_cfg_incoming;
  bank_cfg_t bank_cfg_local;
  /* verilator lint_off UNUSEDSIGNAL */
  logic bank_cfg_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bank_cfg_load;
  logic bank_reload;
  logic bank_reload_any;
  taps_t bank_start;
  bank_cfg_t bank_cfg_next;

  assign bank_cfg_incoming = '{
          mode: csr_lane_cfg.lane.mode,
          main_pos: csr_lane_cfg.ffe.main_pos,
          tap: hrx_ffe_start_taps(csr_lane_cfg)
      };

  hrx_cfg_copy #(
      .CFG_T(bank_cfg_t),
      .RESET_VALUE(BankCfgDefault)
  ) u_bank_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(tiadc_ffe_side_s1.epoch),
      .cfg_active(bank_cfg_incoming),
      .cfg_local(bank_cfg_local),
      .cfg_epoch(bank_cfg_epoch),
      .cfg_load(bank_cfg_load)
  );

  assign bank_reload = bank_cfg_load && (bank_cfg_local.mode != bank_cfg_incoming.mode ||
      bank_cfg_local.main_pos != bank_cfg_incoming.main_pos ||
      !csr_lane_cfg.adapt.ffe_en || bank_cfg_local.tap != bank_cfg_incoming.tap);

  // The sequencer's reload takes the start taps of the block at s1, which
  // are the incoming ones when that block opens an epoch.
  assign bank_cfg_next = bank_cfg_load ? bank_cfg_incoming : bank_cfg_local;
  assign bank_reload_any = bank_reload | seq_lane_reload;
  assign bank_start = bank_cfg_next.tap;

  assign bank_active_en = bank_reload_any | bank_pending;
  assign bank_staged_en = bank_reload_any | adapt_ffe_swap;
  assign bank_active_next = bank_reload_any ? bank_start : bank_staged;
  assign bank_staged_next = bank_reload_any ? bank_start : adapt_ffe_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active <= BankCfgDefault.tap;
    end else if (bank_active_en) begin
      bank_active <= bank_active_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_staged <= BankCfgDefault.tap;
    end else if (bank_staged_en) begin
      bank_staged <= bank_staged_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_pending <= 1'b0;
    end else begin
      bank_pending <= adapt_ffe_swap & ~bank_reload_any;
    end
  end

  // Taps for the next block
  // The placed taps reach 3,456 multipliers, so we select the word of the
  // block at s0 a cycle ahead and register it in one copy per TAP_GROUP slices,
  // placed among them, which leaves the copies a whole cycle to reach their
  // slices. That block opens an epoch when its epoch differs from that of the
  // block at s1, and we place a candidate for either case. The opening one
  // reads csr_lane_cfg while the block is at s0. The register file holds the
  // active bank for HRX_LANE_LAT cycles after a commit, so that is the block's
  // own bank.
  ffe_ctl_t ctl_local_next;
  taps_t bank_active_hold;
  logic bank_reload_next;
  logic open_next;
  taps_t taps_open_next;
  taps_t taps_same_next;
  taps_t taps_next;
  taps_t [Groups-1:0] taps_copy_s1;
  taps_t taps_s1;

  assign ctl_local_next = ctl_load ? csr_ctl : ctl_local;
  assign bank_active_hold = bank_active_en ? bank_active_next : bank_active;
  assign bank_reload_next = bank_cfg_next.mode != bank_cfg_incoming.mode ||
      bank_cfg_next.main_pos != bank_cfg_incoming.main_pos ||
      !csr_lane_cfg.adapt.ffe_en || bank_cfg_next.tap != bank_cfg_incoming.tap;
  assign taps_open_next = place_taps(
      bank_reload_next ? bank_cfg_incoming.tap : bank_active_hold, csr_ctl
  );
  assign taps_same_next = place_taps(bank_active_hold, ctl_local_next);
  assign open_next = top_ffe_epoch_s0 != tiadc_ffe_side_s1.epoch;
  assign taps_next = open_next ? taps_open_next : taps_same_next;

  // Tap copies
  // The copies are identical, and the keep attribute stops synthesis from
  // merging them back into one register.
  for (genvar g = 0; g < Groups; g++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taps_copy_s1[g] <= place_taps(BankCfgDefault.tap, CtlDefault);
      end else begin
        taps_copy_s1[g] <= taps_next;
      end
    end
  end

  assign taps_s1 = taps_copy_s1[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_csr_taps <= place_taps(BankCfgDefault.tap, CtlDefault);
    end else begin
      ffe_csr_taps <= taps_s1;
    end
  end

  // Sample history
  hrx_sample_t [History-1:0] history;
  hrx_sample_t [SYMBOLS+History-1:0] stream_s1;

  assign stream_s1 = {tiadc_ffe_sample_s1, history};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else begin
      history <= stream_s1[SYMBOLS+History-1:SYMBOLS];
    end
  end

  // Output slices
  for (genvar n = 0; n < SYMBOLS; n++) begin : g_slice
    hrx_sample_t [HRX_FFE_TAPS-1:0] window_s1;

    for (genvar j = 0; j < HRX_FFE_TAPS; j++) begin : g_tap
      assign window_s1[j] = stream_s1[n+History-j];
    end

    hrx_ffe_slice u_slice (
        .clk(clk),
        .rst_n(rst_n),
        .ffe_slice_window_s1(window_s1),
        .ffe_slice_tap_s1(taps_copy_s1[n/TAP_GROUP]),
        .slice_ffe_y_s3(ffe_mlse_y_s3[n])
    );
  end

  // Sideband, with the marker following symbol 0
  logic marker_prev;
  hrx_side_t side_s2;
  hrx_side_t side_next_s1;

  always_comb begin
    side_next_s1 = tiadc_ffe_side_s1;
    if (main_pos_s1 != '0) begin
      side_next_s1.marker = marker_prev;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_prev <= 1'b0;
      side_s2 <= '0;
      ffe_mlse_side_s3 <= '0;
    end else begin
      marker_prev <= tiadc_ffe_side_s1.marker;
      side_s2 <= side_next_s1;
      ffe_mlse_side_s3 <= side_s2;
    end
  end

  assign ffe_mlse_side_s2 = side_s2;

endmodule

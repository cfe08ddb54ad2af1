// Assertions for hrx_ffe
module hrx_ffe_checker
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int GROUPS  = 12
) (
    input logic clk,
    input logic rst_n,
    input hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1,
    input hrx_side_t tiadc_ffe_side_s1,
    input logic top_ffe_epoch_s0,
    input logic adapt_ffe_swap,
    input hrx_y_t [SYMBOLS-1:0] ffe_mlse_y_s3,
    input hrx_side_t ffe_mlse_side_s2,
    input hrx_side_t ffe_mlse_side_s3,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] ffe_csr_taps,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] taps_s1,
    input hrx_tap_t [GROUPS-1:0][HRX_FFE_TAPS-1:0] taps_copy_s1,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] taps_open_next,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] taps_same_next,
    input logic bank_reload,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] bank_incoming_tap,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] bank_active,
    input logic [HRX_FFE_POS_W-1:0] main_pos_s1,
    input hrx_tap_t main_tap_s1,
    input hrx_tap_t pre1_tap_s1,
    input logic ctl_load,
    input logic bank_pending,
    input logic seq_lane_reload,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] bank_staged,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] bank_start
);

  localparam int History = HRX_FFE_TAPS - 1;

  // Cycles since reset, saturating at 3
  logic [1:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 2'd3) begin
      settled <= settled + 1'b1;
    end
  end

  // Reference sums for the first and last symbols and for the two that meet
  // the edge of the history. Four symbols keep the checker cheap in top-level
  // runs, while the unit test compares every symbol against the model.
  localparam int Checked = 4;
  localparam int CheckedSymbol[Checked] = '{
      0,
      (History - 1 < SYMBOLS - 1) ? History - 1 : SYMBOLS - 1,
      (History < SYMBOLS - 1) ? History : SYMBOLS - 1,
      SYMBOLS - 1
  };

  hrx_sample_t [History-1:0] ref_history;
  hrx_y_t [Checked-1:0] ref_y_s1;
  hrx_y_t [Checked-1:0] ref_y_s2;
  hrx_y_t [Checked-1:0] ref_y_s3;
  hrx_y_t [Checked-1:0] seen_y_s3;

  always_comb begin
    for (int c = 0; c < Checked; c++) begin
      int n;
      int total;
      n = CheckedSymbol[c];
      total = 32;
      for (int j = 0; j < HRX_FFE_TAPS; j++) begin
        int k;
        k = n - j;
        if (k >= 0) begin
          total += int'(signed'(tiadc_ffe_sample_s1[k])) * int'(signed'(taps_s1[j]));
        end else begin
          total += int'(signed'(ref_history[History+k])) * int'(signed'(taps_s1[j]));
        end
      end
      total = total >>> HRX_FFE_SHIFT;
      if (total > 127) total = 127;
      if (total < -128) total = -128;
      ref_y_s1[c]  = HRX_Y_W'(total);
      seen_y_s3[c] = ffe_mlse_y_s3[n];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_history <= '0;
      ref_y_s2 <= '0;
      ref_y_s3 <= '0;
    end else begin
      for (int i = 0; i < History; i++) begin
        if (i + SYMBOLS < History) begin
          ref_history[i] <= ref_history[i+SYMBOLS];
        end else begin
          ref_history[i] <= tiadc_ffe_sample_s1[i+SYMBOLS-History];
        end
      end
      ref_y_s2 <= ref_y_s1;
      ref_y_s3 <= ref_y_s2;
    end
  end

  output_matches_sum :
  assert property (@(posedge clk) disable iff (!rst_n) seen_y_s3 == ref_y_s3);

  // Taps in place
  placed_main_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(main_pos_s1) < HRX_FFE_TAPS |-> taps_s1[main_pos_s1] == main_tap_s1);

  placed_pre1_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      main_pos_s1 != 0 && int'(main_pos_s1) <= HRX_FFE_TAPS
      |-> taps_s1[main_pos_s1-1] == pre1_tap_s1);

  // Free taps from the bank the block at s1 runs on, seen at s1
  logic free_taps_match;

  always_comb begin
    free_taps_match = 1'b1;
    for (int j = 0; j < HRX_FFE_TAPS; j++) begin
      if (j != int'(main_pos_s1) && j + 1 != int'(main_pos_s1)) begin
        if (taps_s1[j] != (bank_reload ? bank_incoming_tap[j] : bank_active[j])) begin
          free_taps_match = 1'b0;
        end
      end
    end
  end

  free_taps_from_bank :
  assert property (@(posedge clk) disable iff (!rst_n) settled != 0 |-> free_taps_match);

  // Early select: the word registered while the block was at s0 is the
  // candidate its own epoch picks at s1, and every slice group has it
  block_epoch_from_s0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled != 0 |-> tiadc_ffe_side_s1.epoch == $past(
      top_ffe_epoch_s0
  ));

  early_select_matches_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled != 0 |-> taps_s1 == (ctl_load ? $past(
      taps_open_next
  ) : $past(
      taps_same_next
  )));

  tap_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) taps_copy_s1 == {GROUPS{taps_s1}});

  live_taps_follow_block :
  assert property (@(posedge clk) disable iff (!rst_n) settled != 0 |-> ffe_csr_taps == $past(
      taps_s1
  ));

  // Configuration changes only with the epoch
  config_only_at_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled != 0 && !ctl_load |->
      main_pos_s1 == $past(
      main_pos_s1
  ) && main_tap_s1 == $past(
      main_tap_s1
  ) && pre1_tap_s1 == $past(
      pre1_tap_s1
  ));

  bank_only_between_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) settled != 0 && bank_active != $past(
      bank_active
  ) |-> $past(
      ctl_load || bank_pending || seq_lane_reload
  ));

  swap_lands_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_ffe_swap && !ctl_load && !seq_lane_reload |=> bank_pending);

  // The sequencer's reload loads both copies with the start taps of the
  // block at s1 and drops any swap, so the next block runs on them
  hrx_tap_t [HRX_FFE_TAPS-1:0] bank_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_start_q <= '0;
    end else begin
      bank_start_q <= bank_start;
    end
  end

  sequencer_reload_loads_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_lane_reload |=>
      bank_active == bank_start_q && bank_staged == bank_start_q && !bank_pending);

  // Sideband moves with the block
  side_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled >= 2 |->
      ffe_mlse_side_s3.valid == $past(
      tiadc_ffe_side_s1.valid, 2
  ) && ffe_mlse_side_s3.epoch == $past(
      tiadc_ffe_side_s1.epoch, 2
  ) && ffe_mlse_side_s3.detect == $past(
      tiadc_ffe_side_s1.detect, 2
  ));

  side_s2_leads_s3 :
  assert property (@(posedge clk) disable iff (!rst_n) settled != 0 |-> ffe_mlse_side_s3 == $past(
      ffe_mlse_side_s2
  ));

  marker_follows_symbol_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled == 3 |->
      ffe_mlse_side_s3.marker == ($past(
      main_pos_s1, 2
  ) != 0 ? $past(
      tiadc_ffe_side_s1.marker, 3
  ) : $past(
      tiadc_ffe_side_s1.marker, 2
  )));

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ffe_mlse_y_s3, ffe_mlse_side_s2, ffe_mlse_side_s3, ffe_csr_taps}
  ));

endmodule

bind hrx_ffe hrx_ffe_checker #(
    .SYMBOLS(SYMBOLS),
    .GROUPS (Groups)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
    .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
    .top_ffe_epoch_s0(top_ffe_epoch_s0),
    .adapt_ffe_swap(adapt_ffe_swap),
    .ffe_mlse_y_s3(ffe_mlse_y_s3),
    .ffe_mlse_side_s2(ffe_mlse_side_s2),
    .ffe_mlse_side_s3(ffe_mlse_side_s3),
    .ffe_csr_taps(ffe_csr_taps),
    .taps_s1(taps_s1),
    .taps_copy_s1(taps_copy_s1),
    .taps_open_next(taps_open_next),
    .taps_same_next(taps_same_next),
    .bank_reload(bank_reload),
    .bank_incoming_tap(bank_cfg_incoming.tap),
    .bank_active(bank_active),
    .main_pos_s1(main_pos_s1),
    .main_tap_s1(ctl_load ? csr_ctl.main_tap : ctl_local.main_tap),
    .pre1_tap_s1(ctl_load ? csr_ctl.pre1_tap : ctl_local.pre1_tap),
    .ctl_load(ctl_load),
    .bank_pending(bank_pending),
    .seq_lane_reload(seq_lane_reload),
    .bank_staged(bank_staged),
    .bank_start(bank_start)
);

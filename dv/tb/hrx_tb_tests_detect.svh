// DETECT commits from each detector to each other on a locked lane

localparam logic [11:0] DetectAddrAdaptCtrl = 12'h064;
localparam logic [11:0] DetectAddrTarget = 12'h180;
localparam logic [11:0] DetectAddrTargetLive = 12'h380;
localparam int DetectWatchCycles = 400;
localparam int DetectCentreCycles = 256;

// Writes the live taps and targets to their registers and turns their
// adaptation off, so that the commit that follows freezes the tables as
// they stand
task automatic detect_freeze_tables();
  logic [31:0] value;
  int taps[24];
  for (int j = 0; j < 24; j++) begin
    apb_read(AddrFfeTapLive + 12'(4 * j), value);
    taps[j] = $signed(value);
  end
  for (int j = 0; j < 24; j++) begin
    if (j != rx_main && j != rx_main - 1) apb_write(AddrFfeTap + 12'(4 * j), 32'(taps[j]) & 32'h1FF);
  end
  apb_write(AddrFfeMain, {7'h0, 9'(taps[rx_main]), 11'h0, 5'(rx_main)});
  apb_write(AddrFfePre1, rx_main > 0 ? 32'(taps[rx_main-1]) & 32'h1FF : 32'h0);
  for (int i = 0; i < 16; i++) begin
    apb_read(DetectAddrTargetLive + 12'(4 * i), value);
    apb_write(DetectAddrTarget + 12'(4 * i), value & 32'h3FF);
  end
  apb_read(DetectAddrAdaptCtrl, value);
  value[5:3] = 3'b000;
  apb_write(DetectAddrAdaptCtrl, value);
  apb_write(AddrCommit, 32'h1);
  wait_cycles(2 * CommitFlightCycles);
endtask

// One DETECT commit, then a watch over the sampling phase of every block
// against the lock point, the lock, the loss-of-lock event and every bit
task automatic detect_commit_watch(input string name, input int detector, input real centre);
  logic [31:0] value;
  real errors_before;
  real bits_before;
  real slips_before;
  int falls_before;
  real deviation;
  real worst;
  longint worst_cycle;
  longint first;
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  slips_before = hrx_sb_stat("slips");
  falls_before = pcs_falls;
  apb_write(AddrDetect, 32'(detector));
  apb_write(AddrCommit, 32'h1);
  first = apb_done_cycle;
  rx_detect = detector;
  worst = 0.0;
  worst_cycle = -1;
  while (cycle - first < DetectWatchCycles) begin
    @(negedge clk);
    deviation = hrx_tb_block_phase_peak(cycle - 1, centre);
    if (deviation > worst) begin
      worst = deviation;
      worst_cycle = cycle - 1 - first;
    end
  end

  check(worst <= PhaseTrackingTarget, {name, "_phase"}, $sformatf(
        "peak sampling-phase error %0.4f UI from the lock point %0.4f UI, %0d cycles after the COMMIT, limit %0.2f UI",
        worst, centre, worst_cycle, PhaseTrackingTarget));
  apb_read(AddrStatus, value);
  check(value[0] === 1'b1, {name, "_lock"}, $sformatf("STATUS 0x%08h", value));
  apb_read(AddrIrqStatus, value);
  check(value[IrqLol] == 1'b0, {name, "_no_lol"}, $sformatf("IRQ_STATUS 0x%02h", value[6:0]));
  check(pcs_falls == falls_before && pcs_valid === 1'b1, {name, "_valid"}, $sformatf(
        "pcs_valid fell %0d times", pcs_falls - falls_before));
  check(hrx_sb_stat("slips") == slips_before, {name, "_slip"}, $sformatf(
        "%0.0f symbols lost or repeated", hrx_sb_stat("slips") - slips_before));
  check(hrx_sb_stat("errors") == errors_before && hrx_sb_stat("bits") > bits_before, {name, "_data"
        }, $sformatf(
        "%0.0f bits checked, %0.0f errors", hrx_sb_stat("bits") - bits_before,
        hrx_sb_stat("errors") - errors_before));
endtask

// Six commits that take the detector from its start through every ordered
// pair and back, first with the tables adapting and then frozen
task automatic test_commit_detect_all();
  bit locked;
  longint lock_symbols;
  real centre;
  int order[3];
  int path[7];
  acquire(tx_mode, main_position, "commit_detect_all", locked, lock_symbols);
  if (!locked) return;
  run_data(100, "commit_detect_all_before");

  order[0] = detect;
  order[1] = detect == int'(HRX_DETECT_SLICER) ? int'(HRX_DETECT_DFE1) : int'(HRX_DETECT_SLICER);
  order[2] = 3 - order[0] - order[1];
  path = '{order[0], order[1], order[2], order[0], order[2], order[1], order[0]};

  for (int frozen = 0; frozen < 2; frozen++) begin
    string tables;
    tables = frozen ? "frozen" : "adapting";
    if (frozen) begin
      detect_freeze_tables();
      run_data(100, "commit_detect_all_freeze");
    end
    hrx_ph_clear();
    phase_on = 1'b1;
    wait_cycles(DetectCentreCycles);
    phase_on = 1'b0;
    centre = hrx_ph_result("center");
    note($sformatf("tables %s, lock point %0.4f UI, peak error %0.4f UI about it", tables, centre,
                   hrx_ph_result("peak")));
    apb_write(AddrIrqStatus, 32'h7F);
    for (int k = 1; k < 7; k++) begin
      detect_commit_watch($sformatf(
                          "commit_detect_all_%s_%s_%s",
                          tables,
                          detect_name(
                              path[k-1]
                          ),
                          detect_name(
                              path[k]
                          )
                          ), path[k], centre);
    end
  end
  ppm_readout_wait("commit_detect_all");
endtask

task automatic run_detect_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "commit_detect_all": test_commit_detect_all();
    default: found = 1'b0;
  endcase
endtask

`HRX_TB_GROUP(detect)

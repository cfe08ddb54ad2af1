// Locks on wrong decisions, made with register writes alone

localparam logic [11:0] WrongAddrTarget = 12'h180;
localparam logic [11:0] WrongAddrTargetLive = 12'h380;
localparam int WrongLockLimitOpen = 65535;
localparam int WrongErrMagOpen = 255;
localparam int WrongTargetReset[4] = '{-384, -128, 128, 384};
// The commit loads within two cycles of the COMMIT write, as the restart
// tests take it, so block b of the specification is counted from there
localparam int WrongCommitLoadCycles = 2;
localparam int WrongFallDelay = 10;

int wrong_lock_ctrl;
int wrong_lock_limit;
int wrong_adapt_ctrl;

// The error check opened, level and target adaptation off, and the targets
// given, in one commit. Returns the cycle in which the COMMIT write ended.
task automatic wrong_commit(input int targets[16], output longint commit_cycle);
  apb_write(AddrLockLimit, 32'(WrongLockLimitOpen));
  apb_write(AddrLockCtrl, (32'(wrong_lock_ctrl) & 32'hFF00_FFFF) | (32'(WrongErrMagOpen) << 16));
  apb_write(AddrAdaptCtrl, 32'(wrong_adapt_ctrl) & ~32'h28);
  for (int i = 0; i < 16; i++) apb_write(WrongAddrTarget + 12'(4 * i), 32'(targets[i]) & 32'h3FF);
  apb_write(AddrCommit, 32'h1);
  commit_cycle = apb_done_cycle;
endtask

task automatic test_wrong_lock();
  bit locked;
  longint lock_symbols;
  longint lock_cycle;
  longint commit_cycle;
  longint fall_bound;
  longint deadline;
  longint window;
  int targets[16];
  int falls_before;
  logic [31:0] value;
  logic [31:0] status;

  acquire(tx_mode, main_position, "wrong_lock", locked, lock_symbols);
  if (!locked) return;
  run_data(data_cycles, "wrong_lock_first");
  // The readout is checked now, because the wrong lock below moves freq
  ppm_readout_final();
  apb_read(AddrLockCtrl, value);
  wrong_lock_ctrl = int'(value);
  apb_read(AddrLockLimit, value);
  wrong_lock_limit = int'(value);
  apb_read(AddrAdaptCtrl, value);
  wrong_adapt_ctrl = int'(value);
  window = longint'(1) << wrong_lock_ctrl[3:0];
  fall_bound = WrongCommitLoadCycles + WrongFallDelay +
      (longint'(wrong_lock_ctrl[11:8]) + 1) * window;

  // Targets where the lane adapted them keep the lock
  for (int i = 0; i < 16; i++) begin
    apb_read(WrongAddrTargetLive + 12'(4 * i), value);
    targets[i] = $signed(value);
  end
  apb_write(AddrIrqStatus, 32'h7F);
  wrong_commit(targets, commit_cycle);
  run_data(int'(2 * fall_bound), "wrong_lock_live_targets");
  apb_read(AddrStatus, status);
  apb_read(AddrIrqStatus, value);
  check(status[0] && !value[IrqLol], "wrong_lock_live_targets_kept", $sformatf(
        "STATUS 0x%08h and IRQ_STATUS 0x%02h %0d cycles after the commit of the live targets",
        status, value[6:0], cycle - commit_cycle));

  // Every target at zero: the early DFE decides only the outer levels, and
  // the error check no longer sees the wrong decisions
  for (int i = 0; i < 16; i++) targets[i] = 0;
  falls_before = pcs_falls;
  apb_write(AddrIrqStatus, 32'h7F);
  wrong_commit(targets, commit_cycle);
  deadline = commit_cycle + fall_bound;
  while (cycle < deadline && pcs_valid === 1'b1) @(negedge clk);
  wait_cycles(int'(deadline - cycle));
  check(pcs_valid !== 1'b1 && pcs_falls > falls_before, "wrong_lock_valid_low", $sformatf(
        "pcs_valid %s, bound %0d cycles after the COMMIT write",
        pcs_falls > falls_before ? $sformatf("fell %0d cycles after the commit",
                                             pcs_fall_cycle - commit_cycle) :
            "still high",
        fall_bound));
  $display("RESULT wrong_lock mode=%s fall_cycles=%0d bound_cycles=%0d", mode_name(tx_mode),
           pcs_falls > falls_before ? pcs_fall_cycle - commit_cycle : -1, fall_bound);
  apb_read(AddrStatus, status);
  apb_read(AddrIrqStatus, value);
  check(!status[0] && value[IrqLol], "wrong_lock_status", $sformatf(
        "STATUS 0x%08h and IRQ_STATUS 0x%02h %0d cycles after the commit of zero targets", status,
        value[6:0], cycle - commit_cycle));

  // No climb locks while the targets stay at zero. A lane that kept the
  // wrong lock is not followed further.
  if (pcs_falls == falls_before) return;
  apb_write(AddrIrqStatus, 32'h7F);
  wait_lock(int'(relock_bound() + 2 * window), locked, lock_cycle);
  apb_read(AddrIrqStatus, value);
  apb_read(AddrStatus, status);
  check(!locked && !status[0] && value[IrqTimeout] && !value[IrqLock], "wrong_lock_no_relock",
        $sformatf("STATUS 0x%08h and IRQ_STATUS 0x%02h %0d cycles after the loss of lock", status,
                  value[6:0], cycle - commit_cycle));

  // Written back, the lane locks again with clean data
  for (int i = 0; i < 16; i++) targets[i] = WrongTargetReset[i/4];
  for (int i = 0; i < 16; i++) apb_write(WrongAddrTarget + 12'(4 * i), 32'(targets[i]) & 32'h3FF);
  apb_write(AddrLockLimit, 32'(wrong_lock_limit));
  apb_write(AddrLockCtrl, 32'(wrong_lock_ctrl));
  apb_write(AddrAdaptCtrl, 32'(wrong_adapt_ctrl));
  apb_write(AddrCommit, 32'h1);
  apb_write(AddrIrqStatus, 32'h7F);
  relock("wrong_lock_restored", int'(3 * relock_bound()), locked);
  if (locked) run_data(data_cycles, "wrong_lock_restored");

endtask

`HRX_TB_TEST(wrong_lock)

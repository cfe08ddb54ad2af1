// NRZ acquisition tests, dispatched by run_nrz_test

int nrz_climbs;
bit nrz_climbs_done;
hrx_seq_state_e nrz_last_state = HRX_SEQ_RESET;

// Climbs from signal detect to the first lock. The count reads the
// sequencer's state inside the RTL, so a gate-level build leaves it out.
`ifndef HRX_GATE
always @(negedge clk) begin
  if (sigdet_cycle >= 0 && !nrz_climbs_done) begin
    if (u_dut.seq_csr_status.seq_state == HRX_SEQ_FREQ && nrz_last_state != HRX_SEQ_FREQ) begin
      nrz_climbs++;
    end
    if (u_dut.seq_csr_status.seq_state == HRX_SEQ_LOCKED) nrz_climbs_done = 1'b1;
  end
  nrz_last_state = u_dut.seq_csr_status.seq_state;
end
`endif

// Lock on the first climb. A netlist has no sequencer state to count climbs
// in, so there the check fails.
function automatic void check_first_climb(input string name, input longint lock_symbols);
`ifdef HRX_GATE
  check(1'b0, name, "no sequencer state to count climbs in a netlist");
`else
  check(nrz_climbs == 1, name, $sformatf("locked on climb %0d after %0d UI", nrz_climbs,
                                         lock_symbols));
`endif
endfunction

// Lock on the first climb. The bound is one climb that DETECT ends at its
// last window, from the timers as programmed.
task automatic test_nrz_acquire();
  bit locked;
  longint lock_symbols;
  logic [31:0] value;
  longint debounce;
  longint climb_blocks;
  longint bound_symbols;
  acquire(tx_mode, main_position, "nrz_acquire", locked, lock_symbols);

  apb_read(AddrSeqSd, value);
  debounce = longint'(value[15:0]);
  apb_read(AddrSeqFreq, value);
  climb_blocks = longint'(value[19:0]);
  apb_read(AddrSeqPhase, value);
  climb_blocks += longint'(value[19:0]);
  apb_read(AddrSeqAdapt, value);
  climb_blocks += 3 * longint'(value[19:0]);
  apb_read(AddrLockCtrl, value);
  climb_blocks += 16 * (longint'(1) << value[3:0]);
  // Two cycles of signal-detect synchronizer and one of the registered status
  bound_symbols = (debounce + climb_blocks + 3) * SYMBOLS;

  $display("RESULT lock_ui=%0d climbs=%0d bound_ui=%0d mode=%s channel=%s ppm=%0.1f",
           locked ? lock_symbols : -1, nrz_climbs, bound_symbols, mode_name(tx_mode),
           channel_name, ppm);
  if (!locked) return;
  check_first_climb("nrz_acquire_first_climb", lock_symbols);
  check(lock_symbols <= bound_symbols, "nrz_acquire_bound", $sformatf(
        "%0d UI from signal detect to lock, bound %0d UI", lock_symbols, bound_symbols));
  run_data(data_cycles, "nrz_acquire");
endtask

task automatic run_nrz_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "nrz_acquire": test_nrz_acquire();
    default: found = 1'b0;
  endcase
endtask

#!/usr/bin/env python3
"""Hamina-RX reference model: channels, ADC vectors and unit vectors."""

import argparse
import os
import sys
import time


sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import adc  # noqa: E402
import cases_adapt  # noqa: E402
import cases_cdr  # noqa: E402
import cases_ffe  # noqa: E402
import cases_lvl  # noqa: E402
import cases_mlse  # noqa: E402
import cases_mon  # noqa: E402
import cases_out  # noqa: E402
import cases_seq  # noqa: E402
import cases_tiadc  # noqa: E402
import channel  # noqa: E402
import lockmon  # noqa: E402
import loop  # noqa: E402
import precision  # noqa: E402
import reach  # noqa: E402
import twin  # noqa: E402
import viterbi  # noqa: E402
from vecfile import pack_rows, write_text  # noqa: E402

SCRIPT = "dv/model/hrx_model.py"


def write_channels(out):
    channels = {}
    for name in channel.CHANNELS:
        for suffix, baud in (("", channel.BAUD), ("_26g", channel.BAUD / 2)):
            ch = channel.get(name, baud)
            channels[name + suffix] = ch
            write_channel(out, name + suffix, ch)
    # The clean channel keeps its pulse in UI at either rate. The pulse the
    # testbench derives from the fast one has a cursor of 20.3 LSB, outer
    # levels near the ADC's rails and a first post-cursor of 0.14 LSB.
    for suffix, baud in (("", channel.BAUD), ("_26g", channel.BAUD / 2)):
        channels["clean" + suffix] = channel.get("clean", baud)
        write_channel(out, "clean" + suffix, channels["clean" + suffix])
    return channels


def write_channel(out, file_name, ch):
    levels = " ".join(f"{v:.4f}" for v in ch.levels)
    if ch.name == "clean":
        shape = [f"# rolloff {channel.CLEAN['rolloff']:.2f}",
                 f"# post1 {channel.CLEAN['post1']:.2f}"]
    else:
        shape = [f"# loss_db {channel.CHANNELS[ch.name]['loss_db']:.1f}"]
    lines = [
        "# format hrx_pulse 1",
        f"# channel {ch.name}",
        f"# baud {ch.baud:.6g}",
    ] + shape + [
        f"# ui_steps {channel.UI_STEPS}",
        f"# samples {ch.pulse.size}",
        f"# cursor {ch.cursor}",
        f"# levels {levels}",
        f"# signal_power {ch.signal_power:.3f}",
    ]
    lines += [f"{v:.6f}" for v in ch.pulse]
    write_text(os.path.join(out, "channel", f"{file_name}.txt"), SCRIPT, lines)

    rows = ["# fields: main tap0 .. tap23",
            "# tap[main] is FFE_MAIN, tap[main-1] is FFE_PRE1"]
    for main in range(24):
        taps, _ = ch.taps(main)
        rows.append(f"{main} " + " ".join(str(t) for t in taps))
    write_text(os.path.join(out, "channel", f"{file_name}_taps.txt"), SCRIPT, rows)


def write_adc(out, name, snr_db):
    ch = channel.get(name)
    for symbols in (144, 16):
        slices = 48 if symbols == 144 else 16
        blocks = 200 if symbols == 144 else 400
        samples, syms = adc.adc_blocks(ch, blocks, symbols, snr_db, seed=5, slices=slices,
                                       warmup=4 * slices)
        lines = [f"# channel {name}, SNR {snr_db:g} dB, cursor phase, slice mismatch on",
                 f"# SYMBOLS = {symbols}, ADC_SLICES = {slices}",
                 "# columns: adc_sample symbols"]
        for sample_word, symbol_word in zip(pack_rows(samples, 7), pack_rows(syms, 2)):
            lines.append(f"{sample_word:x} {symbol_word:x}")
        tag = f"{snr_db:g}".replace(".", "p")
        write_text(os.path.join(out, "adc", f"{name}_snr{tag}_s{symbols}.vec"), SCRIPT, lines)


UNITS = [cases_ffe, cases_mlse, cases_cdr, cases_out, cases_tiadc, cases_lvl, cases_seq,
         cases_adapt, cases_mon]


def unit_name(module):
    return module.__name__.replace("cases_", "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--channel", choices=list(channel.CHANNELS))
    parser.add_argument("--snr", type=float, default=25.0)
    parser.add_argument("--unit", action="append", choices=[unit_name(u) for u in UNITS],
                        help="write the vectors of this unit's module only (cdr holds pd and lf)")
    args = parser.parse_args()

    start = time.time()
    if args.unit:
        count = 0
        for unit in UNITS:
            if unit_name(unit) in args.unit:
                for symbols in (144, 16):
                    count += len(unit.write(args.out, symbols))
        print(f"model: {count} unit vector files in {time.time() - start:.1f} s")
        return

    write_channels(args.out)
    names = [args.channel] if args.channel else list(channel.CHANNELS)
    for name in names:
        write_adc(args.out, name, args.snr)
    count = 0
    for unit in UNITS:
        for symbols in (144, 16):
            count += len(unit.write(args.out, symbols))
    print(f"model: {count} unit vector files")
    viterbi.write_taps(args.out, SCRIPT)
    reach.write(args.out)

    # Float twin, stage precision, loop and lock-monitor analysis
    lines = twin.report(names, args.snr)
    lines += precision.report()
    lines += loop.report()
    lines += loop.lock_point_report()
    lines += lockmon.report()
    lines += viterbi.report()[0]
    for line in lines:
        print(line)
    write_text(os.path.join(args.out, "model_report.txt"), SCRIPT, lines)
    print(f"model: done in {time.time() - start:.1f} s")


if __name__ == "__main__":
    main()

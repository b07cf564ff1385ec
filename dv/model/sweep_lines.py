# =============================================================================
# sweep_lines.py : stimulus commands of the admission waits, reset sweeps and
# abort pairs, which the decoder and ORBGRAND testbenches read alike
# =============================================================================


class SweepLines:
    """Mixed into a case writer that collects its stimulus in self.lines and
    writes a frame's F and B lines with frame_lines."""

    def admitted(self, frames, cycles):
        """Wait until the given number of frames more have been admitted,
        then the given number of cycles."""
        self.lines.append(f"ADM {frames:x} {cycles:x}")

    def step(self):
        self.lines.append("STEP")

    def end_sweep(self):
        self.lines.append("END")

    def abort_pair_lines(self, spacing, first_beat, beats):
        """The testbench's side of an abort pair: its command and its frame."""
        self.lines.append(f"AB2 {spacing:x} {first_beat:x}")
        self.frame_lines(beats)

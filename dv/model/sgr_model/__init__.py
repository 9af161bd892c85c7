"""Bit-true reference model of the Shangrao-RSP signal chain.

Complex data are pairs of int64 numpy arrays (re, im). The main entry
points are fft.fft and fft.to_natural for transform vectors,
chain.run_frame for one frame of ADC samples, chain.run_recording for a
recording of stream beats, compare.compare_frame for observed data, and
reference.requirement_figures for the float64 comparison.
"""

from .chain import FrameResult, run_frame, run_recording
from .fft import fft, fft_natural, to_natural, twiddle_table
from .params import BUILDS, Build, Profile, Tables

__all__ = ["FrameResult", "run_frame", "run_recording", "fft", "fft_natural", "to_natural", "twiddle_table",
           "BUILDS", "Build", "Profile", "Tables"]

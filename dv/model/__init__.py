"""Reference model of the bridge for the top-level tests."""

from .ntb import (BAR_NONE, BAR_REGS, BAR_SYNC, BAR_WINDOWS, CYCLES_PER_US, Dest, NtbModel, SideCfg, Verdict,
                  split_read, split_write)
from .regs import Err, Params, win_reg, writable_registers
from .tlp import Kind, Tlp, atomic, completion, mem_read, mem_write, message

"""BAR0 register map of one side"""

# Offsets come from the reference model's register map, so the two never disagree
from model.regs import (  # noqa: F401
    REG_ID,
    REG_CAPS,
    REG_CTRL,
    REG_STATUS,
    REG_CPL_TIMEOUT,
    REG_WIN_BASE,
    REG_WIN_STRIDE,
    WIN_OFS_BASE_LO,
    WIN_OFS_BASE_HI,
    WIN_OFS_XLAT_LO,
    WIN_OFS_XLAT_HI,
    WIN_OFS_CTRL,
    WIN_OFS_INFLIGHT,
    REG_LUT_BASE,
    REG_RID_BASE,
    REG_DB_RING,
    REG_DB_STATUS,
    REG_DB_MASK,
    REG_SPAD_OUT,
    REG_SPAD_IN,
    REG_ERR_STATUS,
    REG_ERR_MASK,
    REG_ERR_FIRST,
    REG_ERR_HDR_LOG,
    REG_ERR_COUNT,
    CPL_TIMEOUT_RESET_US,
    EDY_ID_VALUE,
)

WIN_CTRL_ENABLE = 1 << 0
WIN_CTRL_FABRIC_ONLY = 1 << 1
ID_VALUE = EDY_ID_VALUE

STATUS_OWN_LINK_UP = 1 << 0
STATUS_PEER_LINK_UP = 1 << 1
STATUS_OWN_DOWN = 1 << 2
STATUS_PEER_DOWN = 1 << 3

# error types: bit of ERR_STATUS and index of ERR_COUNT
ERR_MALFORMED = 0
ERR_POISONED = 1
ERR_UNSUPPORTED = 2
ERR_UNKNOWN_RID = 3
ERR_PEER_DOWN = 4
ERR_UNEXP_CPL = 5
ERR_BAD_CPL = 6
ERR_CPL_TIMEOUT = 7
ERR_CPL_STATUS = 8
ERR_RX_DISCARD = 9
ERR_LINK_DOWN = 10
ERR_CPL_OVERRUN = 11
N_ERR_TYPE = 12

# advertised RX credits of each side
PH_ADV = 64
PD_ADV = 1024
NPH_ADV = 64
NPD_ADV = 128


def window_reg(index, offset):
    return REG_WIN_BASE + REG_WIN_STRIDE * index + offset


def caps_value(n_win, n_lut, n_tag, n_lock, sync_kib):
    log2 = lambda value: value.bit_length() - 1
    return (n_win | log2(n_lut) << 8 | log2(n_tag) << 16 | log2(n_lock) << 24
            | (log2(sync_kib) - 4) << 28)

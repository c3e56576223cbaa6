// ============================================================================
// sir_cr_defs.vh : carrier-recovery context and annotation layouts
// ============================================================================
// Included inside module bodies after sir_defs.vh.

// ----------------------------------------------------------------------------
// Loop widths
// ----------------------------------------------------------------------------
localparam integer SIR_CR_THETA_W   = 32;  // unsigned, 2^32 is one cycle
localparam integer SIR_CR_FRQ_W     = 32;  // signed, 2^-32 cycles per symbol
localparam integer SIR_CR_ERR_W     = 16;  // signed, 4096 is one radian
localparam integer SIR_CR_ACC_W     = 24;
localparam integer SIR_CR_MET_W     = 16;
localparam integer SIR_CR_OFF_BASE  = 10;  // offload share f >> (10 + FOFF)
localparam integer SIR_CR_SHARE_W   = SIR_CR_FRQ_W - SIR_CR_OFF_BASE;
localparam integer SIR_CR_HACC_W    = 22;  // header sums, up to 64 symbols

// header error limits as 256 * tan, 15, 30 and 60 deg for 8PSK, QPSK and BPSK data
localparam integer SIR_CR_HDR_TAN_8PSK = 68;
localparam integer SIR_CR_HDR_TAN_QPSK = 147;
localparam integer SIR_CR_HDR_TAN_BPSK = 443;
localparam integer SIR_CR_HDR_TAN_W    = 9;

// ----------------------------------------------------------------------------
// Context word
// ----------------------------------------------------------------------------
localparam integer SIR_CR_CX_THETA   = 0;
localparam integer SIR_CR_CX_FREQ    = SIR_CR_CX_THETA + SIR_CR_THETA_W;
localparam integer SIR_CR_CX_ERR     = SIR_CR_CX_FREQ + SIR_CR_FRQ_W;
localparam integer SIR_CR_CX_LEVEL   = SIR_CR_CX_ERR + SIR_CR_ERR_W;
localparam integer SIR_CR_CX_ERR_DD  = SIR_CR_CX_LEVEL + SIR_CR_ERR_W;
localparam integer SIR_CR_CX_ERR_MOD = SIR_CR_CX_ERR_DD + 1;
localparam integer SIR_CR_CX_ACTIVE  = SIR_CR_CX_ERR_MOD + 2;
localparam integer SIR_CR_CX_HOLD    = SIR_CR_CX_ACTIVE + 1;
localparam integer SIR_CR_CX_MOD     = SIR_CR_CX_HOLD + 1;
localparam integer SIR_CR_CX_ACC_I   = SIR_CR_CX_MOD + 2;
localparam integer SIR_CR_CX_ACC_Q   = SIR_CR_CX_ACC_I + SIR_CR_ACC_W;
localparam integer SIR_CR_CX_BSAT    = SIR_CR_CX_ACC_Q + SIR_CR_ACC_W;
localparam integer SIR_CR_CX_DUE     = SIR_CR_CX_BSAT + 1;
localparam integer SIR_CR_CX_METRIC  = SIR_CR_CX_DUE + 2;
localparam integer SIR_CR_CX_AMP     = SIR_CR_CX_METRIC + SIR_CR_MET_W;
localparam integer SIR_CR_CX_LOCK    = SIR_CR_CX_AMP + SIR_CR_MET_W;
localparam integer SIR_CR_CX_LOST    = SIR_CR_CX_LOCK + 1;
localparam integer SIR_CR_CX_SLIP    = SIR_CR_CX_LOST + 1;
localparam integer SIR_CR_CX_COAST   = SIR_CR_CX_SLIP + 1;
localparam integer SIR_CR_CX_DROP    = SIR_CR_CX_COAST + 1;
localparam integer SIR_CR_CX_HACC_E  = SIR_CR_CX_DROP + 1;
localparam integer SIR_CR_CX_HACC_L  = SIR_CR_CX_HACC_E + SIR_CR_HACC_W;
localparam integer SIR_CR_CX_HBAD    = SIR_CR_CX_HACC_L + SIR_CR_HACC_W;
localparam integer SIR_CR_CX_ORDER   = SIR_CR_CX_HBAD + 3;
localparam integer SIR_CR_CX_W       = SIR_CR_CX_ORDER + SIR_INDEX_W;

// ----------------------------------------------------------------------------
// Symbol annotations, final at stage 1
// ----------------------------------------------------------------------------
localparam integer SIR_CR_ANN_TAG       = 0;
localparam integer SIR_CR_ANN_KIND      = SIR_CR_ANN_TAG + SIR_TAG_W;
localparam integer SIR_CR_ANN_INDEX     = SIR_CR_ANN_KIND + SIR_KIND_W;
localparam integer SIR_CR_ANN_MOD       = SIR_CR_ANN_INDEX + SIR_INDEX_W;
localparam integer SIR_CR_ANN_LAST      = SIR_CR_ANN_MOD + 2;
localparam integer SIR_CR_ANN_DISCARD   = SIR_CR_ANN_LAST + 1;
localparam integer SIR_CR_ANN_SYM_MOD   = SIR_CR_ANN_DISCARD + 1;
localparam integer SIR_CR_ANN_PARITY    = SIR_CR_ANN_SYM_MOD + 2;
localparam integer SIR_CR_ANN_KNOWN     = SIR_CR_ANN_PARITY + 1;
localparam integer SIR_CR_ANN_DECIDE    = SIR_CR_ANN_KNOWN + 1;
localparam integer SIR_CR_ANN_PD        = SIR_CR_ANN_DECIDE + 1;
localparam integer SIR_CR_ANN_POINT     = SIR_CR_ANN_PD + 1;
localparam integer SIR_CR_ANN_FB_PHASE  = SIR_CR_ANN_POINT + 3;
localparam integer SIR_CR_ANN_ACTIVE    = SIR_CR_ANN_FB_PHASE + SIR_PHASE_W;
localparam integer SIR_CR_ANN_HOLD      = SIR_CR_ANN_ACTIVE + 1;
localparam integer SIR_CR_ANN_MOD_NEXT  = SIR_CR_ANN_HOLD + 1;
localparam integer SIR_CR_ANN_ACC_I     = SIR_CR_ANN_MOD_NEXT + 2;
localparam integer SIR_CR_ANN_ACC_Q     = SIR_CR_ANN_ACC_I + SIR_CR_ACC_W;
localparam integer SIR_CR_ANN_BSAT      = SIR_CR_ANN_ACC_Q + SIR_CR_ACC_W;
localparam integer SIR_CR_ANN_DUE       = SIR_CR_ANN_BSAT + 1;
localparam integer SIR_CR_ANN_LOST      = SIR_CR_ANN_DUE + 2;
localparam integer SIR_CR_ANN_SLIP      = SIR_CR_ANN_LOST + 1;
localparam integer SIR_CR_ANN_BLOCK_END = SIR_CR_ANN_SLIP + 1;
localparam integer SIR_CR_ANN_SOF_START = SIR_CR_ANN_BLOCK_END + 1;
localparam integer SIR_CR_ANN_COAST     = SIR_CR_ANN_SOF_START + 1;
localparam integer SIR_CR_ANN_DROP      = SIR_CR_ANN_COAST + 1;
localparam integer SIR_CR_ANN_HACC_E    = SIR_CR_ANN_DROP + 1;
localparam integer SIR_CR_ANN_HACC_L    = SIR_CR_ANN_HACC_E + SIR_CR_HACC_W;
localparam integer SIR_CR_ANN_ORDER     = SIR_CR_ANN_HACC_L + SIR_CR_HACC_W;
localparam integer SIR_CR_ANN_W         = SIR_CR_ANN_ORDER + SIR_INDEX_W;

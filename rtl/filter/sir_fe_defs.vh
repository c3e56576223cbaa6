// ============================================================================
// sir_fe_defs.vh : filter engine widths and sideband layout
// ============================================================================

// ----------------------------------------------------------------------------
// Input buffer
// ----------------------------------------------------------------------------
localparam integer SIR_FE_REGION_LOG2 = 7;  // pairs per carrier region
localparam integer SIR_FE_PTR_W       = SIR_FE_REGION_LOG2 + 1;
localparam integer SIR_FE_PAIR_W      = 4 * SIR_CIC_W;
localparam integer SIR_FE_BUF_W       = SIR_FE_PAIR_W + 2;  // pair, sat, retune
localparam integer SIR_FE_BUF_SAT     = SIR_FE_PAIR_W;
localparam integer SIR_FE_BUF_RETUNE  = SIR_FE_PAIR_W + 1;

// ----------------------------------------------------------------------------
// Sideband carried with every sample through the filters
// ----------------------------------------------------------------------------
localparam integer SIR_FE_INFO_CAR_LSB = 0;  // 4 bits
localparam integer SIR_FE_INFO_GEN_LSB = 4;  // 2 bits
localparam integer SIR_FE_INFO_WIDE    = 6;
localparam integer SIR_FE_INFO_CLS_LSB = 7;  // 2 bits, compensator class
localparam integer SIR_FE_INFO_RETUNE  = 9;
localparam integer SIR_FE_INFO_SAT     = 10;
localparam integer SIR_FE_INFO_LAST    = 11;
localparam integer SIR_FE_INFO_W       = 12;

// ----------------------------------------------------------------------------
// Filter arithmetic
// ----------------------------------------------------------------------------
localparam integer SIR_FE_CPX_W  = 2 * SIR_SMP_W;  // {q, i}
localparam integer SIR_FE_PRE_W  = SIR_SMP_W + 1;  // folded tap pair
localparam integer SIR_FE_ACC_W  = 40;
localparam integer SIR_FE_SAT_SPAN = 80;  // pairs counted for the saturation share
localparam integer SIR_FE_SAT_LAG  = 32;  // newest pairs not yet under the central RRC taps
localparam integer SIR_FE_SAT_HIST = SIR_FE_SAT_SPAN + SIR_FE_SAT_LAG;
localparam integer SIR_FE_SAT_CNT_W = 7;

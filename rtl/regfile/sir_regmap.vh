// ============================================================================
// sir_regmap.vh : register map, offsets and fields
// ============================================================================
// Included inside module bodies after sir_defs.vh. Byte offsets on a 12-bit
// APB address. tools/gen_regs_h.py turns this file into sw/sir_demod_regs.h,
// so every value here is a plain constant or a sum of constants.

// ----------------------------------------------------------------------------
// Pages
// ----------------------------------------------------------------------------
localparam integer SIR_RF_CAR_BASE    = 'h800;  // carrier page k at base + k * stride
localparam integer SIR_RF_CAR_STRIDE  = 'h080;
localparam integer SIR_RF_LOOP_BASE   = 'h100;  // loop status of carrier k at base + k * stride
localparam integer SIR_RF_LOOP_STRIDE = 'h020;

// ----------------------------------------------------------------------------
// Global page
// ----------------------------------------------------------------------------
localparam integer SIR_RF_ID         = 'h000;  // RO
localparam integer SIR_RF_CTRL       = 'h004;  // RW
localparam integer SIR_RF_STATUS     = 'h008;  // RO
localparam integer SIR_RF_GEN        = 'h00C;  // RO
localparam integer SIR_RF_INT_STATUS = 'h010;  // W1C
localparam integer SIR_RF_INT_ENABLE = 'h014;  // RW
localparam integer SIR_RF_RESTART    = 'h018;  // RW, GO reads 0

localparam [31:0]  SIR_RF_ID_VALUE = 32'h5344_0100;

// CTRL
localparam integer SIR_RF_CTRL_STEER_EN = 0;
localparam [31:0]  SIR_RF_CTRL_RESET    = 32'h0000_0001;

// STATUS
localparam integer SIR_RF_STATUS_LOCK_LSB        = 0;   // cr_lock of every carrier
localparam integer SIR_RF_STATUS_LOCK_W          = 16;
localparam integer SIR_RF_STATUS_REFUSED_CAR_LSB = 16;  // carrier of the last refusal
localparam integer SIR_RF_STATUS_REFUSED_CAR_W   = 4;
localparam integer SIR_RF_STATUS_REFUSED_RATE    = 20;  // last refusal: sample rate sum
localparam integer SIR_RF_STATUS_REFUSED_CREDIT  = 21;  // last refusal: credit sum
localparam integer SIR_RF_STATUS_REFUSED_RANGE   = 22;  // last refusal: value out of range
localparam integer SIR_RF_STATUS_REFUSED_SYMRATE = 23;  // last refusal: symbol rate sum

// GEN, two bits per carrier
localparam integer SIR_RF_GEN_W = 2;

// RESTART
localparam integer SIR_RF_RESTART_CAR_LSB = 0;
localparam integer SIR_RF_RESTART_CAR_W   = 4;
localparam integer SIR_RF_RESTART_GO      = 8;

// Event bits, shared by INT_STATUS, INT_ENABLE and the carrier STICKY register
localparam integer SIR_RF_EVT_REFUSED  = 0;
localparam integer SIR_RF_EVT_OVF      = 1;
localparam integer SIR_RF_EVT_TRUNC    = 2;
localparam integer SIR_RF_EVT_LOL      = 3;
localparam integer SIR_RF_EVT_HDR_FAIL = 4;
localparam integer SIR_RF_EVT_SLIP     = 5;
localparam integer SIR_RF_EVT_SOF_MISS = 6;
localparam integer SIR_RF_EVT_W        = 7;

// ----------------------------------------------------------------------------
// Loop status block, offsets within the block of one carrier
// ----------------------------------------------------------------------------
// A read of FREQ_OFFSET takes the snapshot of all five values.
localparam integer SIR_RF_FREQ_OFFSET = 'h000;  // RO, snapshot
localparam integer SIR_RF_RATE_CORR   = 'h004;  // RO
localparam integer SIR_RF_NOISE_VAR   = 'h008;  // RO
localparam integer SIR_RF_EQ_MAIN     = 'h00C;  // RO
localparam integer SIR_RF_HDR_STATUS  = 'h010;  // RO

localparam integer SIR_RF_FREQ_OFFSET_W     = SIR_NCO_W;
localparam integer SIR_RF_RATE_CORR_W       = SIR_TIM_CORR_W;
localparam integer SIR_RF_NOISE_VAR_W       = SIR_NV_W;
localparam [31:0]  SIR_RF_NOISE_VAR_RESET   = 32'h0000_4000;
localparam integer SIR_RF_EQ_MAIN_W         = SIR_EQ_TAP_W;
localparam [31:0]  SIR_RF_EQ_MAIN_RESET     = 32'h0000_0003;

// HDR_STATUS
localparam integer SIR_RF_HDR_STATUS_HDR_LSB    = 0;   // decoded header bits h17 to h0
localparam integer SIR_RF_HDR_STATUS_HDR_W      = 18;
localparam integer SIR_RF_HDR_STATUS_NCORR_LSB  = 18;  // corrected bits
localparam integer SIR_RF_HDR_STATUS_NCORR_W    = 2;
localparam integer SIR_RF_HDR_STATUS_RESULT_LSB = 20;  // SIR_RF_HDR_RESULT_*
localparam integer SIR_RF_HDR_STATUS_RESULT_W   = 2;
localparam integer SIR_RF_HDR_STATUS_PENDING    = 22;  // found in search, awaits its SOF
localparam integer SIR_RF_HDR_STATUS_CONFIRMED  = 23;  // header of a confirmed frame
localparam integer SIR_RF_HDR_STATUS_W          = 24;

localparam integer SIR_RF_HDR_RESULT_NONE     = 0;
localparam integer SIR_RF_HDR_RESULT_DECODED  = 1;
localparam integer SIR_RF_HDR_RESULT_FAILED   = 2;
localparam integer SIR_RF_HDR_RESULT_RESERVED = 3;

// ----------------------------------------------------------------------------
// Carrier page, offsets within the page
// ----------------------------------------------------------------------------
localparam integer SIR_RF_CFG      = 'h000;  // RW, ten shadow words
localparam integer SIR_RF_ACT      = 'h028;  // RO, ten active words
localparam integer SIR_RF_CSTATUS  = 'h050;  // RO
localparam integer SIR_RF_STICKY   = 'h054;  // W1C
localparam integer SIR_RF_CNT_CLR  = 'h058;  // WO, reads 0
localparam integer SIR_RF_EQ_RANGE = 'h05C;  // RO, counter SIR_RF_CNT_EQ_RANGE
localparam integer SIR_RF_CNT      = 'h060;  // RO, eight counters

// CSTATUS
localparam integer SIR_RF_CSTATUS_ACQ_LSB = 0;
localparam integer SIR_RF_CSTATUS_ACQ_W   = 3;
localparam integer SIR_RF_CSTATUS_LOCK    = 3;
localparam integer SIR_RF_CSTATUS_GEN_LSB = 4;
localparam integer SIR_RF_CSTATUS_GEN_W   = 2;
localparam integer SIR_RF_CSTATUS_GUARD   = 6;  // restart guard running

// Counters, index i at SIR_RF_CNT + 4 * i, and bit i of CNT_CLR
localparam integer SIR_RF_CNT_FRAMES   = 0;
localparam integer SIR_RF_CNT_HDR_FAIL = 1;
localparam integer SIR_RF_CNT_HDR_CORR = 2;
localparam integer SIR_RF_CNT_TRUNC    = 3;
localparam integer SIR_RF_CNT_SLIP     = 4;
localparam integer SIR_RF_CNT_SOF_MISS = 5;
localparam integer SIR_RF_CNT_OVF      = 6;
localparam integer SIR_RF_CNT_SKIP     = 7;
localparam integer SIR_RF_CNT_NUM      = 8;  // counters at SIR_RF_CNT
localparam integer SIR_RF_CNT_EQ_RANGE = 8;  // at SIR_RF_EQ_RANGE, CNT_CLR bit 8
localparam integer SIR_RF_CNT_ALL_NUM  = 9;

// ----------------------------------------------------------------------------
// Settings words, fields within each word
// ----------------------------------------------------------------------------
// Bits outside these fields read as zero and ignore writes.
localparam [31:0]  SIR_RF_CFG_MASK0 = 32'hFFFF_FFFF;
localparam [31:0]  SIR_RF_CFG_MASK1 = 32'hFFFF_FFFF;
localparam [31:0]  SIR_RF_CFG_MASK2 = 32'h03FF_FFFF;
localparam [31:0]  SIR_RF_CFG_MASK3 = 32'hFFFF_FFFF;
localparam [31:0]  SIR_RF_CFG_MASK4 = 32'hFFFF_FFFF;
localparam [31:0]  SIR_RF_CFG_MASK5 = 32'hFFFF_FFFF;
localparam [31:0]  SIR_RF_CFG_MASK6 = 32'hFFFF_FFFF;
localparam [31:0]  SIR_RF_CFG_MASK7 = 32'h00FF_FFFF;
localparam [31:0]  SIR_RF_CFG_MASK8 = 32'h00FF_FFFF;
localparam [31:0]  SIR_RF_CFG_MASK9 = 32'h0000_00FF;

// word 0
localparam integer SIR_RF_CFG_ENABLE      = SIR_CFG_ENABLE;
localparam integer SIR_RF_CFG_ROLLOFF_LSB = SIR_CFG_ROLLOFF_LSB;
localparam integer SIR_RF_CFG_ROLLOFF_W   = 2;
localparam integer SIR_RF_CFG_RATIO_LSB   = SIR_CFG_RATIO_LSB;
localparam integer SIR_RF_CFG_RATIO_W     = 8;
localparam integer SIR_RF_CFG_SHIFT_LSB   = SIR_CFG_SHIFT_LSB;
localparam integer SIR_RF_CFG_SHIFT_W     = 5;
localparam integer SIR_RF_CFG_SPSFRAC_LSB = SIR_CFG_SPSFRAC_LSB;
localparam integer SIR_RF_CFG_SPSFRAC_W   = 8;
localparam integer SIR_RF_CFG_CREDIT_LSB  = SIR_CFG_CREDIT_LSB;
localparam integer SIR_RF_CFG_CREDIT_W    = 8;
// word 1
localparam integer SIR_RF_CFG_FREQ_LSB    = SIR_CFG_FREQ_LSB - 32;
localparam integer SIR_RF_CFG_FREQ_W      = 32;
// word 2
localparam integer SIR_RF_CFG_STEP_LSB    = SIR_CFG_STEP_LSB - 64;
localparam integer SIR_RF_CFG_STEP_W      = 26;
// word 3
localparam integer SIR_RF_CFG_TIM_KPA_LSB  = SIR_CFG_TIM_KPA_LSB - 96;
localparam integer SIR_RF_CFG_TIM_KIA_LSB  = SIR_CFG_TIM_KIA_LSB - 96;
localparam integer SIR_RF_CFG_EQ_CMA_LSB  = SIR_CFG_EQ_CMA_LSB - 96;
localparam integer SIR_RF_CFG_EQ_LMS_LSB  = SIR_CFG_EQ_LMS_LSB - 96;
localparam integer SIR_RF_CFG_EQ_LEAK_LSB = SIR_CFG_EQ_LEAK_LSB - 96;
localparam integer SIR_RF_CFG_PLL_KPA_LSB = SIR_CFG_PLL_KPA_LSB - 96;
localparam integer SIR_RF_CFG_PLL_KIA_LSB = SIR_CFG_PLL_KIA_LSB - 96;
localparam integer SIR_RF_CFG_PLL_KPT_LSB = SIR_CFG_PLL_KPT_LSB - 96;
localparam integer SIR_RF_CFG_GAIN_W      = 4;
// word 4
localparam integer SIR_RF_CFG_PLL_KIT_LSB = SIR_CFG_PLL_KIT_LSB - 128;
localparam integer SIR_RF_CFG_FOFF_LSB    = SIR_CFG_FOFF_LSB - 128;
localparam integer SIR_RF_CFG_FOFF_W      = 4;
localparam integer SIR_RF_CFG_DGAIN_LSB   = SIR_CFG_DGAIN_LSB - 128;
localparam integer SIR_RF_CFG_DGAIN_W     = 8;
localparam integer SIR_RF_CFG_THRESH_LSB  = SIR_CFG_THRESH_LSB - 128;
localparam integer SIR_RF_CFG_THRESH_W    = 8;
localparam [7:0]   SIR_RF_THRESH_RESET    = 8'hC0;  // 12.0, every other settings bit resets to 0
localparam integer SIR_RF_CFG_MISS_LSB    = SIR_CFG_MISS_LSB - 128;
localparam integer SIR_RF_CFG_MISS_W      = 4;
localparam integer SIR_RF_CFG_TRKHDR_LSB  = SIR_CFG_TRKHDR_LSB - 128;
localparam integer SIR_RF_CFG_TRKHDR_W    = 4;
// word 5
localparam integer SIR_RF_CFG_HDRTO_LSB   = SIR_CFG_HDRTO_LSB - 160;
localparam integer SIR_RF_CFG_HDRTO_W     = 16;
localparam integer SIR_RF_CFG_SETTLE_LSB  = SIR_CFG_SETTLE_LSB - 160;
localparam integer SIR_RF_CFG_SETTLE_W    = 16;
// word 6
localparam integer SIR_RF_CFG_LOL_LSB     = SIR_CFG_LOL_LSB - 192;
localparam integer SIR_RF_CFG_LOL_W       = 16;
localparam integer SIR_RF_CFG_HOLD_LSB    = SIR_CFG_HOLD_LSB - 192;
localparam integer SIR_RF_CFG_HOLD_W      = 16;
// word 7
localparam integer SIR_RF_CFG_REACQ_LSB   = SIR_CFG_REACQ_LSB - 224;
localparam integer SIR_RF_CFG_REACQ_W     = 16;
localparam integer SIR_RF_CFG_SATTH_LSB   = SIR_CFG_SATTH_LSB - 224;
localparam integer SIR_RF_CFG_SATTH_W     = 8;
// word 8
localparam integer SIR_RF_CFG_SCALE_LSB   = SIR_CFG_SCALE_LSB - 256;
localparam integer SIR_RF_CFG_SCALE_W     = 24;
// word 9
localparam integer SIR_RF_CFG_TIM_KPT_LSB = SIR_CFG_TIM_KPT_LSB - 288;
localparam integer SIR_RF_CFG_TIM_KIT_LSB = SIR_CFG_TIM_KIT_LSB - 288;

// ----------------------------------------------------------------------------
// Channel plan
// ----------------------------------------------------------------------------
// Rate table entry e(R) = ceil(2^16 / R). The entries round up, so a plan
// whose sum is within the limit is never past 400 MS/s.
localparam integer SIR_RF_RATIO_MIN   = 2;
localparam integer SIR_RF_RATIO_MAX   = 128;
localparam integer SIR_RF_RATE_FRAC_W = 16;
localparam integer SIR_RF_RATE_LIMIT  = 123361;
// Symbol-rate weight t = ceil(a(R) b(F) / 2^20) from a(R) = ceil(2^20 / R) and
// b(F) = ceil(2^28 / (512 + F)). An entry exceeds its exact weight by less
// than 1.493, so the limit floor(2^28 / 425 + 16 x 1.493) accepts every plan
// at or below 128 Msym/s.
localparam integer SIR_RF_SYM_INV_W   = 20;
localparam integer SIR_RF_SYM_ENTRY_W = 19;
localparam integer SIR_RF_SYM_LIMIT   = 631636;

// ============================================================================
// sir_defs.vh : shared widths, tags, states and field layouts
// ============================================================================
// Included inside module bodies, so everything here is a localparam.

// ----------------------------------------------------------------------------
// Carriers and generations
// ----------------------------------------------------------------------------
localparam integer SIR_NCAR          = 16;
localparam integer SIR_CAR_W         = 4;
localparam integer SIR_GEN_W         = 2;
localparam integer SIR_RESTART_GUARD = 1024;  // clocks between restarts of one carrier

// ----------------------------------------------------------------------------
// Data widths
// ----------------------------------------------------------------------------
localparam integer SIR_ADC_W     = 12;  // sample bus I and Q
localparam integer SIR_NCO_W     = 32;  // NCO phase and frequency word
localparam integer SIR_MIX_W     = 12;  // mixer product
localparam integer SIR_CIC_ACC_W = 40;  // CIC integrators and combs
localparam integer SIR_CIC_W     = 16;  // CIC output
localparam integer SIR_SMP_W     = 16;  // engine, timing, equalizer and symbol samples
localparam integer SIR_SEQ_W     = 12;  // per-carrier symbol sequence number
localparam integer SIR_PHASE_W   = 16;  // carrier phase, unsigned, 2^16 = one cycle
localparam integer SIR_FREQ_W    = 20;  // frequency, signed, 2^-20 cycles per symbol
localparam integer SIR_LLR_W     = 6;
localparam integer SIR_LLR_MAX   = 31;
localparam integer SIR_NV_W      = 16;  // noise variance, unsigned, SIR_SYM_ONE^2 >> 8 = 65536
localparam integer SIR_TIM_STEP_W = 26; // timing NCO step, U2.24
localparam integer SIR_TIM_CORR_W = 21; // timing loop integrator, signed, 2^-24 like the step

// Nominal symbol amplitude at the equalizer output (Q3.12)
localparam integer SIR_SYM_ONE = 4096;

// ----------------------------------------------------------------------------
// Tag carried by every sample and symbol after the front end
// ----------------------------------------------------------------------------
localparam integer SIR_TAG_CAR_LSB = 0;
localparam integer SIR_TAG_GEN_LSB = 4;
localparam integer SIR_TAG_SAT     = 6;   // saturation seen in this item's span
localparam integer SIR_TAG_RETUNE  = 7;   // first item after a frame-sync retune
localparam integer SIR_TAG_ONTIME  = 8;   // T/2 stream: 1 on-time, 0 midpoint
localparam integer SIR_TAG_FIRST   = 9;   // first data symbol of a frame
localparam integer SIR_TAG_SEQ_LSB = 10;  // symbol sequence, set at issue
localparam integer SIR_TAG_EQLAT   = 22;  // equalizer output at its longer latency
localparam integer SIR_TAG_EQRANGE = 23;  // equalizer shift past its window range
localparam integer SIR_TAG_W       = 24;

// ----------------------------------------------------------------------------
// Frame format
// ----------------------------------------------------------------------------
localparam integer SIR_SOF_LEN     = 32;
localparam integer SIR_HDR_LEN     = 36;
localparam integer SIR_HDR_K       = 18;
localparam integer SIR_PILOT_LEN   = 32;
localparam integer SIR_BLOCK_LEN   = 1024;
localparam integer SIR_LEN_FIELD_W = 5;
localparam [31:0]  SIR_SOF_WORD    = 32'h65D0_2A49;  // first symbol is bit 31
localparam [31:0]  SIR_PILOT_WORD  = 32'h0000_0000;

// Header fields, bit positions within the 18 decoded bits
localparam integer SIR_HDR_MOD_LSB    = 16;  // 2 bits
localparam integer SIR_HDR_CODE_LSB   = 13;  // 3 bits
localparam integer SIR_HDR_PILOT      = 12;
localparam integer SIR_HDR_LENGTH_LSB = 7;   // 5 bits
localparam integer SIR_HDR_STREAM_LSB = 0;   // 7 bits

// Modulations
localparam [1:0] SIR_MOD_BPSK = 2'd0;  // pi/2-BPSK
localparam [1:0] SIR_MOD_QPSK = 2'd1;
localparam [1:0] SIR_MOD_8PSK = 2'd2;
localparam [1:0] SIR_MOD_RSVD = 2'd3;

// Symbol kinds, annotated by the frame synchronizer
localparam integer SIR_KIND_W     = 3;
localparam [2:0]   SIR_KIND_NONE  = 3'd0;  // position unknown
localparam [2:0]   SIR_KIND_SOF   = 3'd1;
localparam [2:0]   SIR_KIND_HDR   = 3'd2;
localparam [2:0]   SIR_KIND_DATA  = 3'd3;
localparam [2:0]   SIR_KIND_PILOT = 3'd4;
localparam integer SIR_INDEX_W    = 6;     // position within SOF, header or pilot block

// ----------------------------------------------------------------------------
// Acquisition states
// ----------------------------------------------------------------------------
localparam integer SIR_ACQ_W         = 3;
localparam [2:0]   SIR_ACQ_SEARCH    = 3'd0;
localparam [2:0]   SIR_ACQ_ACQUIRE   = 3'd1;
localparam [2:0]   SIR_ACQ_FRAMELOCK = 3'd2;
localparam [2:0]   SIR_ACQ_TRACK     = 3'd3;
localparam [2:0]   SIR_ACQ_HOLD      = 3'd4;
localparam [2:0]   SIR_ACQ_REACQ     = 3'd5;

// Frame synchronizer events to the acquisition controller, one bit each
localparam integer SIR_FSE_W          = 6;
localparam integer SIR_FSE_SOF        = 0;  // SOF detected
localparam integer SIR_FSE_HDR_OK     = 1;  // header decoded
localparam integer SIR_FSE_HDR_FAIL   = 2;  // header failed or timed out
localparam integer SIR_FSE_SOF_MISS   = 3;  // flywheel expected an SOF and saw none
localparam integer SIR_FSE_LOCK_LOST  = 4;  // miss limit reached
localparam integer SIR_FSE_SETTLE_TO  = 5;  // settle timeout after a retune

// ----------------------------------------------------------------------------
// Mode events to the units ahead of the symbol queue
// ----------------------------------------------------------------------------
// A mode decided behind the queue at symbol n of a carrier takes effect in
// the timing unit at that carrier's own symbol n + SIR_MODE_DELAY. The timing
// unit passes the filter choice on to the engine for the carrier's own burst
// b + SIR_MODE_BURSTS, b being the bursts it has seen end. Neither effect
// depends on the latency of the queue or on other carriers. Carrier recovery,
// behind the queue, applies its two bits at the same symbol index by the
// tag's seq.
localparam integer SIR_MODE_W        = 4;
localparam integer SIR_MODE_WIDE     = 0;  // filter engine: search filter
localparam integer SIR_MODE_TRACK    = 1;  // timing loop: tracking gear
localparam integer SIR_MODE_CR_TRACK = 2;  // carrier recovery: tracking gear
localparam integer SIR_MODE_FOUND    = 3;  // carrier recovery: carrier out of search
localparam integer SIR_MODE_DELAY  = 256;  // symbols, above the worst decision latency
localparam integer SIR_BURST_CNT_W = 8;    // per-carrier burst index, modulo 256
localparam integer SIR_MODE_BURSTS = 4;    // bursts, above the engine's lead on timing

// ----------------------------------------------------------------------------
// Filter engine and symbol queue budgets
// ----------------------------------------------------------------------------
localparam integer SIR_FE_BURST     = 32;  // engine outputs per burst
localparam integer SIR_BURST_SYMS   = 18;  // most symbols one burst can produce
localparam integer SIR_EQ_LOOKAHEAD = 3;   // equalizer look-ahead in symbols, the longer latency
localparam integer SIR_FB_DELAY     = 4;   // carrier-recovery feedback delay in symbols
localparam integer SIR_SQ_HOLD_MAX  = 48;  // symbol periods to a header-wait release

// ----------------------------------------------------------------------------
// Loop status readout
// ----------------------------------------------------------------------------
// Mixer bank, timing, equalizer and demapper return the state of the requested carrier
// this many clocks after the carrier index, all sampled at the same edge.
localparam integer SIR_STAT_LAT = 2;
localparam integer SIR_EQ_TAP_W = 3;  // equalizer tap index, 0 to 7

// ----------------------------------------------------------------------------
// Output
// ----------------------------------------------------------------------------
localparam integer SIR_AXIS_W       = 64;
localparam integer SIR_LLR_PER_BEAT = 10;
localparam integer SIR_OB_BEATS     = 2048;
localparam integer SIR_OB_PAGE      = 32;   // beats per page
localparam integer SIR_OB_PAGES     = 64;

// TUSER layout
localparam integer SIR_TUSER_W          = 32;
localparam integer SIR_TUSER_SOF        = 0;
localparam integer SIR_TUSER_HDR_LSB    = 1;   // 18 bits
localparam integer SIR_TUSER_NCORR_LSB  = 19;  // 2 bits
localparam integer SIR_TUSER_SAT        = 21;
localparam integer SIR_TUSER_SLIP       = 22;
localparam integer SIR_TUSER_LOCKLOST   = 23;
localparam integer SIR_TUSER_TRUNC      = 24;
localparam integer SIR_TUSER_NLLR_LSB   = 25;  // 4 bits, valid LLRs in this beat
localparam integer SIR_TUSER_EQRANGE    = 29;  // equalizer shift past its window range

// ----------------------------------------------------------------------------
// Per-carrier settings, ten 32-bit words in register order
// ----------------------------------------------------------------------------
localparam integer SIR_CFG_WORDS = 10;
localparam integer SIR_CFG_W     = 32 * SIR_CFG_WORDS;

// word 0, CTRL
localparam integer SIR_CFG_ENABLE      = 0;
localparam integer SIR_CFG_ROLLOFF_LSB = 1;    // 2 bits: 0.05, 0.10, 0.20, 0.35
localparam integer SIR_CFG_RATIO_LSB   = 3;    // 8 bits: CIC ratio R, 2 to 128
localparam integer SIR_CFG_RATIO_W     = 8;
localparam integer SIR_CFG_SHIFT_LSB   = 11;   // 5 bits: CIC output shift
localparam integer SIR_CFG_SHIFT_W     = 5;
localparam integer SIR_CFG_SPSFRAC_LSB = 16;   // 8 bits: (sps - 2) * 256 at the engine output
localparam integer SIR_CFG_CREDIT_LSB  = 24;   // 8 bits: output pages
// word 1, NCO_FREQ
localparam integer SIR_CFG_FREQ_LSB    = 32;   // 32 bits
// word 2, TIM_STEP
localparam integer SIR_CFG_STEP_LSB    = 64;   // 26 bits: U2.24, two over sps
// word 3, GAIN0
localparam integer SIR_CFG_TIM_KPA_LSB = 96;   // 4-bit shifts from here on
localparam integer SIR_CFG_TIM_KIA_LSB = 100;
localparam integer SIR_CFG_EQ_CMA_LSB  = 104;
localparam integer SIR_CFG_EQ_LMS_LSB  = 108;
localparam integer SIR_CFG_EQ_LEAK_LSB = 112;
localparam integer SIR_CFG_PLL_KPA_LSB = 116;
localparam integer SIR_CFG_PLL_KIA_LSB = 120;
localparam integer SIR_CFG_PLL_KPT_LSB = 124;
// word 4, GAIN1
localparam integer SIR_CFG_PLL_KIT_LSB = 128;
localparam integer SIR_CFG_FOFF_LSB    = 132;  // 4 bits: offload shift
localparam integer SIR_CFG_DGAIN_LSB   = 136;  // 8 bits: demapper gain, U4.4
localparam integer SIR_CFG_THRESH_LSB  = 144;  // 8 bits: SOF threshold, U4.4
localparam integer SIR_CFG_MISS_LSB    = 152;  // 4 bits: flywheel miss limit
localparam integer SIR_CFG_TRKHDR_LSB  = 156;  // 4 bits: good headers to enter track
// word 5, TIMER0
localparam integer SIR_CFG_HDRTO_LSB   = 160;  // 16 bits: header wait, clocks
localparam integer SIR_CFG_SETTLE_LSB  = 176;  // 16 bits: settle timeout, symbols
// word 6, TIMER1
localparam integer SIR_CFG_LOL_LSB     = 192;  // 16 bits: loss-of-lock timer, symbols
localparam integer SIR_CFG_HOLD_LSB    = 208;  // 16 bits: hold timer, symbols
// word 7, TIMER2
localparam integer SIR_CFG_REACQ_LSB   = 224;  // 16 bits: reacquire timer, symbols
localparam integer SIR_CFG_SATTH_LSB   = 240;  // 8 bits: clipped share that freezes, U0.8
// word 8, STEER
localparam integer SIR_CFG_SCALE_LSB   = 256;  // 24 bits: NCO units per 2^-20 cycle/symbol, U10.14
// word 9, GAIN2
localparam integer SIR_CFG_TIM_KPT_LSB = 288;  // 4 bits: timing loop, tracking gear
localparam integer SIR_CFG_TIM_KIT_LSB = 292;

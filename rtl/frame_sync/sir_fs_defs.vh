// ============================================================================
// sir_fs_defs.vh : frame synchronizer state encodings
// ============================================================================
// Included inside module bodies after sir_defs.vh.

// ----------------------------------------------------------------------------
// Flywheel modes
// ----------------------------------------------------------------------------
localparam [1:0] FW_OFF   = 2'd0;  // no frame grid
localparam [1:0] FW_KNOWN = 2'd1;  // length from a decoded header
localparam [1:0] FW_ANY   = 2'd2;  // after a lost header, any legal length

// ----------------------------------------------------------------------------
// Cursor parts
// ----------------------------------------------------------------------------
localparam [2:0] P_SOF    = 3'd0;
localparam [2:0] P_HDR    = 3'd1;
localparam [2:0] P_FIRST  = 3'd2;
localparam [2:0] P_DATA   = 3'd3;
localparam [2:0] P_PILOT  = 3'd4;
localparam [2:0] P_LOST   = 3'd5;

// ----------------------------------------------------------------------------
// Settle states
// ----------------------------------------------------------------------------
localparam [1:0] ST_IDLE  = 2'd0;
localparam [1:0] ST_MARK  = 2'd1;  // waiting for the retune tag
localparam [1:0] ST_RUN   = 2'd2;

// ----------------------------------------------------------------------------
// Header states
// ----------------------------------------------------------------------------
localparam [1:0] HST_IDLE = 2'd0;
localparam [1:0] HST_WAIT = 2'd1;
localparam [1:0] HST_OK   = 2'd2;
localparam [1:0] HST_FAIL = 2'd3;

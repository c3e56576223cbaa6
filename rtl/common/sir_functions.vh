// ============================================================================
// sir_functions.vh : shared saturation and restart functions
// ============================================================================
// Included inside module bodies after sir_defs.vh.

localparam integer SIR_SAT16_IN_W = 40;  // widest argument of sat16

// ----------------------------------------------------------------------------
// Saturation to 16 bits
// ----------------------------------------------------------------------------
// The argument is sign-extended to the input width, so a signed value held
// in an unsigned vector must be passed through $signed.
function automatic [15:0] sat16;
  input signed [SIR_SAT16_IN_W-1:0] value;
  begin
    if (value > 32767) begin
      sat16 = 16'h7fff;
    end else if (value < -32768) begin
      sat16 = 16'h8000;
    end else begin
      sat16 = value[15:0];
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Restart of a carrier
// ----------------------------------------------------------------------------
function automatic restarted;
  input restart_valid;
  input [SIR_CAR_W-1:0] restart_car;
  input [SIR_CAR_W-1:0] car;
  begin
    restarted = restart_valid && (restart_car == car);
  end
endfunction

// ============================================================================
// hk_secded_enc.sv  SECDED check bit generator
// ============================================================================

// Code word: {data, overall parity, Hamming bits}. Data bit i sits at Hamming
// position i of the positions from 3 upward that are not powers of two, and
// Hamming bit j covers every position with bit j set. The overall parity bit
// makes the whole word even, so the all-zero word is a valid code.
module hk_secded_enc #(
    parameter  int DATA_W  = hk_pkg::ENTRY_W,
    parameter  int CHECK_W = hk_pkg::ECC_W,
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  localparam int HAM_W = CHECK_W - 1;

  function automatic logic [DATA_W-1:0] cover_mask(int check);
    logic [DATA_W-1:0] mask;
    int                place;
    mask  = '0;
    place = 3;
    for (int i = 0; i < DATA_W; i++) begin
      while ((place & (place - 1)) == 0) place++;
      mask[i] = ((place >> check) & 1) != 0;
      place++;
    end
    return mask;
  endfunction

  // ---- Geometry check ------------------------------------------------------
  if ((1 << HAM_W) < DATA_W + HAM_W + 1) begin : g_too_narrow
    $error("hk_secded_enc: %0d check bits cannot cover %0d data bits", CHECK_W, DATA_W);
  end

  // ---- Hamming bits --------------------------------------------------------
  logic [HAM_W-1:0] hamming;

  for (genvar j = 0; j < HAM_W; j++) begin : g_check
    localparam logic [DATA_W-1:0] COVER = cover_mask(j);
    assign hamming[j] = ^(data & COVER);
  end

  // ---- Overall parity ------------------------------------------------------
  assign code = {data, ^{data, hamming}, hamming};

endmodule

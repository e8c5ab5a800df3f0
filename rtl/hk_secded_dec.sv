// ============================================================================
// hk_secded_dec.sv  SECDED check and single-bit correction
// ============================================================================

module hk_secded_dec #(
    parameter  int DATA_W  = hk_pkg::ENTRY_W,
    parameter  int CHECK_W = hk_pkg::ECC_W,
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [ CODE_W-1:0] code,
    output logic [ CODE_W-1:0] fixed,
    output logic [ DATA_W-1:0] data,
    output logic               corrected,
    output logic               uncorrectable,
    output logic [CHECK_W-1:0] syndrome
);

  localparam int HAM_W = CHECK_W - 1;
  localparam int LAST_POS = DATA_W + HAM_W;

  function automatic int data_position(int index);
    int place;
    place = 2;
    for (int i = 0; i <= index; i++) begin
      place++;
      while ((place & (place - 1)) == 0) place++;
    end
    return place;
  endfunction

  // ---- Syndrome ------------------------------------------------------------
  logic [DATA_W-1:0] raw_data;
  logic [CODE_W-1:0] recoded;
  logic [ HAM_W-1:0] position;
  logic              parity_error;
  logic              in_range;

  assign raw_data = code[CODE_W-1:CHECK_W];

  hk_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_recode (
      .data(raw_data),
      .code(recoded)
  );

  assign position      = recoded[HAM_W-1:0] ^ code[HAM_W-1:0];
  assign parity_error  = ^code;
  assign in_range      = position <= HAM_W'(LAST_POS);

  // A syndrome past the last used position with odd parity is at least a
  // triple error, so it is reported as uncorrectable and nothing is flipped.
  assign corrected     = parity_error && in_range;
  assign uncorrectable = parity_error ? !in_range : (position != '0);
  assign syndrome      = {parity_error, position};

  // ---- Correction ----------------------------------------------------------
  logic [DATA_W-1:0] data_flip;
  logic [ HAM_W-1:0] check_flip;

  for (genvar i = 0; i < DATA_W; i++) begin : g_data
    localparam logic [HAM_W-1:0] POSITION = HAM_W'(data_position(i));
    assign data_flip[i] = corrected && (position == POSITION);
  end

  for (genvar j = 0; j < HAM_W; j++) begin : g_check
    assign check_flip[j] = corrected && (position == HAM_W'(1 << j));
  end

  assign fixed = code ^ {data_flip, corrected && (position == '0), check_flip};
  assign data  = fixed[CODE_W-1:CHECK_W];

  logic unused_recoded;
  assign unused_recoded = ^recoded[CODE_W-1:HAM_W];

endmodule

// ============================================================================
// hwd_secded_enc.sv  Hsiao (72,64) SECDED encoder with address folding
// ============================================================================

module hwd_secded_enc
  import hwd_pkg::*;
#(
    parameter int ADDR_W = 1
) (
    input  logic [ ECC_DATA_W-1:0] i_data,
    input  logic [     ADDR_W-1:0] i_addr,
    output logic [ECC_CHECK_W-1:0] o_check
);

  // --------------------------------------------------------------------------
  // Parity-check matrix
  // --------------------------------------------------------------------------
  // Data bits take the 56 weight-3 columns and the eight rotations of 8'h1f,
  // which leaves every row with 26 data bits. Address bits take the remaining
  // weight-5 columns in ascending order.
  localparam int MAX_ADDR_W = 48;
  localparam int COLUMNS = ECC_DATA_W + ADDR_W;

  typedef logic [ECC_CHECK_W-1:0] column_t;

  function automatic column_t column(input int index);
    int      seen;
    column_t value;
    column_t result;
    seen   = 0;
    result = '0;
    if (index >= 56 && index < ECC_DATA_W) begin
      value  = column_t'(8'h1f);
      result = (value << (index - 56)) | (value >> (ECC_CHECK_W - (index - 56)));
    end else begin
      for (int weight = 3; weight <= 5; weight += 2) begin
        for (int code = 0; code < 256; code++) begin
          value = column_t'(code);
          if ($countones(value) == weight && !(weight == 5 && is_rotation(value))) begin
            if (seen == (index < 56 ? index : index - 8)) result = value;
            seen++;
          end
        end
      end
    end
    return result;
  endfunction

  function automatic logic is_rotation(input column_t value);
    logic found;
    found = 1'b0;
    for (int shift = 0; shift < ECC_CHECK_W; shift++) begin
      if (value == column_t'((16'h1f1f << shift) >> 8)) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic [ECC_CHECK_W-1:0][COLUMNS-1:0] row_masks();
    logic    [ECC_CHECK_W-1:0][COLUMNS-1:0] masks;
    column_t                                value;
    masks = '0;
    for (int index = 0; index < COLUMNS; index++) begin
      value = column(index);
      for (int row = 0; row < ECC_CHECK_W; row++) masks[row][index] = value[row];
    end
    return masks;
  endfunction

  localparam logic [ECC_CHECK_W-1:0][COLUMNS-1:0] ROW_MASK = row_masks();

  // --------------------------------------------------------------------------
  // Check bits
  // --------------------------------------------------------------------------
  logic [COLUMNS-1:0] word;

  assign word = {i_addr, i_data};

  for (genvar row = 0; row < ECC_CHECK_W; row++) begin : g_row
    assign o_check[row] = ^(word & ROW_MASK[row]);
  end

  if (ADDR_W > MAX_ADDR_W) begin : g_addr_too_wide
    $error("hwd_secded_enc: ADDR_W above %0d", MAX_ADDR_W);
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  always_comb begin
    if (!$isunknown({i_addr, i_data})) assert (!$isunknown(o_check));
  end
`endif

endmodule

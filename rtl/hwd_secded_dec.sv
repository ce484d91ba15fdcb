// ============================================================================
// hwd_secded_dec.sv  Hsiao (72,64) SECDED decoder with address folding
// ============================================================================

module hwd_secded_dec
  import hwd_pkg::*;
#(
    parameter int ADDR_W = 1
) (
    input  logic [ ECC_DATA_W-1:0] i_data,
    input  logic [ECC_CHECK_W-1:0] i_check,
    input  logic [     ADDR_W-1:0] i_addr,
    output logic [ ECC_DATA_W-1:0] o_data,
    output logic                   o_single,
    output logic                   o_double
);

  typedef logic [ECC_CHECK_W-1:0] column_t;

  // --------------------------------------------------------------------------
  // Data columns
  // --------------------------------------------------------------------------
  // Same data columns as hwd_secded_enc. An address column, a weight-7 column
  // or an unused weight-5 column never flips a bit, so it decodes as double.
  function automatic column_t data_column(input int index);
    int      seen;
    column_t value;
    column_t result;
    seen   = 0;
    result = '0;
    if (index >= 56) begin
      value  = column_t'(8'h1f);
      result = (value << (index - 56)) | (value >> (ECC_CHECK_W - (index - 56)));
    end else begin
      for (int code = 0; code < 256; code++) begin
        value = column_t'(code);
        if ($countones(value) == 3) begin
          if (seen == index) result = value;
          seen++;
        end
      end
    end
    return result;
  endfunction

  function automatic logic [ECC_DATA_W-1:0][ECC_CHECK_W-1:0] data_columns();
    logic [ECC_DATA_W-1:0][ECC_CHECK_W-1:0] columns;
    for (int index = 0; index < ECC_DATA_W; index++) columns[index] = data_column(index);
    return columns;
  endfunction

  localparam logic [ECC_DATA_W-1:0][ECC_CHECK_W-1:0] DATA_COLUMN = data_columns();

  // --------------------------------------------------------------------------
  // Syndrome
  // --------------------------------------------------------------------------
  logic [ECC_CHECK_W-1:0] expected;
  logic [ECC_CHECK_W-1:0] syndrome;

  hwd_secded_enc #(
      .ADDR_W(ADDR_W)
  ) u_enc (
      .i_data (i_data),
      .i_addr (i_addr),
      .o_check(expected)
  );

  assign syndrome = expected ^ i_check;

  // --------------------------------------------------------------------------
  // Correction
  // --------------------------------------------------------------------------
  logic [ECC_DATA_W-1:0] flip;
  logic                  check_bit;

  for (genvar bit_index = 0; bit_index < ECC_DATA_W; bit_index++) begin : g_flip
    assign flip[bit_index] = syndrome == DATA_COLUMN[bit_index];
  end

  assign check_bit = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign o_data    = i_data ^ flip;
  assign o_single  = |flip | check_bit;
  assign o_double  = |syndrome & ~o_single;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  always_comb begin
    if (!$isunknown({i_data, i_check, i_addr})) begin
      assert ($onehot0(flip));
      assert (!(o_single && o_double));
    end
  end
`endif

endmodule

// -----------------------------------------------------------------------------
// dh_data_ecc_pkg.sv : SECDED (72,64) check matrix
// -----------------------------------------------------------------------------
package dh_data_ecc_pkg;

  // ===========================================================================
  // Code size
  // ===========================================================================
  localparam int unsigned EccDataWidth = 64;
  localparam int unsigned EccCheckWidth = 8;

  typedef logic [EccDataWidth-1:0] ecc_data_t;
  typedef logic [EccCheckWidth-1:0] ecc_check_t;

  // ===========================================================================
  // Hsiao columns
  // ===========================================================================
  // Data bits 0..55 take the 56 weight-3 columns in increasing order and bits
  // 56..63 the eight rotations of 8'h1f, which gives every check bit 26 data
  // bits. Every column has odd weight, so a double error never aliases to a
  // single one.
  function automatic logic [EccDataWidth-1:0][EccCheckWidth-1:0] hsiao_columns();
    logic        [ EccDataWidth-1:0][EccCheckWidth-1:0] columns;
    int unsigned                                        count;
    logic        [  EccCheckWidth:0]                    value;
    logic        [EccCheckWidth-1:0]                    rotated;

    columns = '0;
    count   = 0;
    for (value = '0; value < (1 << EccCheckWidth); value++) begin
      if ($countones(value[EccCheckWidth-1:0]) == 3) begin
        columns[count] = value[EccCheckWidth-1:0];
        count++;
      end
    end

    for (int unsigned shift = 0; shift < EccCheckWidth; shift++) begin
      rotated              = (8'h1f << shift) | (8'h1f >> (EccCheckWidth - shift));
      columns[count+shift] = rotated;
    end
    return columns;
  endfunction

  localparam logic [EccDataWidth-1:0][EccCheckWidth-1:0] HsiaoColumns = hsiao_columns();

  // Data bits covered by each check bit
  function automatic logic [EccCheckWidth-1:0][EccDataWidth-1:0] hsiao_rows();
    logic [EccCheckWidth-1:0][EccDataWidth-1:0] rows;
    for (int unsigned row = 0; row < EccCheckWidth; row++) begin
      for (int unsigned column = 0; column < EccDataWidth; column++) begin
        rows[row][column] = HsiaoColumns[column][row];
      end
    end
    return rows;
  endfunction

  localparam logic [EccCheckWidth-1:0][EccDataWidth-1:0] HsiaoRows = hsiao_rows();

endpackage

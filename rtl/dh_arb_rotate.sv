// -----------------------------------------------------------------------------
// dh_arb_rotate.sv : one-hot pick from a rotating start
// -----------------------------------------------------------------------------
module dh_arb_rotate #(
    parameter  int unsigned Width      = 8,
    localparam int unsigned StartWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] request,
    input  logic [StartWidth-1:0] start,
    output logic [     Width-1:0] grant
);

  always_comb begin
    grant = '0;
    for (int k = Width - 1; k >= 0; k--) begin
      int unsigned index;
      index = int'(start) + k;
      if (index >= Width) begin
        index = index - Width;
      end
      if (request[index]) begin
        grant        = '0;
        grant[index] = 1'b1;
      end
    end
  end

endmodule

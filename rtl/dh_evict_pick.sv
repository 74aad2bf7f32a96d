// -----------------------------------------------------------------------------
// dh_evict_pick.sv : round-robin pick in logarithmic depth
// -----------------------------------------------------------------------------
module dh_evict_pick #(
    parameter  int unsigned Width    = 16,
    localparam int unsigned IdxWidth = $clog2(Width)
) (
    input  logic [   Width-1:0] request,
    input  logic [IdxWidth-1:0] last,
    output logic                valid,
    output logic [IdxWidth-1:0] index
);

  // ===========================================================================
  // Requests after the last pick, else all
  // ===========================================================================
  logic [Width-1:0] after_last;
  logic [Width-1:0] candidates;
  logic [Width-1:0] below;
  logic [Width-1:0] lowest;

  always_comb begin
    for (int unsigned i = 0; i < Width; i++) begin
      after_last[i] = IdxWidth'(i) > last;
    end
  end

  assign candidates = ((request & after_last) != '0) ? (request & after_last) : request;

  // Lowest set bit, found with a prefix OR of log2(Width) levels
  always_comb begin
    below = candidates << 1;
    for (int unsigned step = 1; step < Width; step = step * 2) begin
      below = below | (below << step);
    end
  end

  assign lowest = candidates & ~below;

  // ===========================================================================
  // One-hot to index
  // ===========================================================================
  always_comb begin
    index = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      index |= lowest[i] ? IdxWidth'(i) : '0;
    end
  end

  assign valid = request != '0;

endmodule

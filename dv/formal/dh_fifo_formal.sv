// -----------------------------------------------------------------------------
// dh_fifo_formal.sv : FIFO proof wrapper
// -----------------------------------------------------------------------------
module dh_fifo_formal #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 3
) (
    input logic             clk,
    input logic             push,
    input logic [Width-1:0] push_data,
    input logic             pop,
    input logic             tag_now
);

  localparam int unsigned CountWidth = unsigned'($clog2(Depth + 1));

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic reset_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  assign rst_n = !reset_q;

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic                  full;
  logic                  empty;
  logic [     Width-1:0] pop_data;
  logic [CountWidth-1:0] count;

  dh_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  // ===========================================================================
  // Expected count and one tagged entry
  // ===========================================================================
  // Push and pop are left free, so the proof covers the unit's own guards.
  // The tagged entry is chosen by the solver and remembers how many entries
  // were ahead of it.
  logic                  push_en;
  logic                  pop_en;
  logic [CountWidth-1:0] expected_count_q;
  logic                  tag_valid_q;
  logic [     Width-1:0] tag_data_q;
  logic [CountWidth-1:0] tag_ahead_q;

  assign push_en = push && !full;
  assign pop_en  = pop && !empty;

  always_ff @(posedge clk) begin
    if (reset_q) begin
      expected_count_q <= '0;
      tag_valid_q      <= 1'b0;
    end else begin
      expected_count_q <= expected_count_q + CountWidth'(push_en) - CountWidth'(pop_en);
      if (tag_valid_q && pop_en) begin
        tag_ahead_q <= tag_ahead_q - 1'b1;
        if (tag_ahead_q == '0) begin
          tag_valid_q <= 1'b0;
        end
      end
      if (!tag_valid_q && push_en && tag_now) begin
        tag_valid_q <= 1'b1;
        tag_data_q  <= push_data;
        tag_ahead_q <= count - CountWidth'(pop_en);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!reset_q) begin
      a_count_range : assert (count <= CountWidth'(Depth));
      a_count_step : assert (count == expected_count_q);
      a_full_flag : assert (full == (count == CountWidth'(Depth)));
      a_empty_flag : assert (empty == (count == '0));
      a_tag_inside : assert (!tag_valid_q || (tag_ahead_q < count));
      if (tag_valid_q && pop_en && (tag_ahead_q == '0)) begin
        a_order_kept : assert (pop_data == tag_data_q);
      end
    end
  end

endmodule

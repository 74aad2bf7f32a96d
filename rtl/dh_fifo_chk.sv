// -----------------------------------------------------------------------------
// dh_fifo_chk.sv : assertions for dh_fifo
// -----------------------------------------------------------------------------
module dh_fifo_chk #(
    parameter int unsigned Depth      = 4,
    parameter int unsigned Width      = 8,
    parameter int unsigned CountWidth = unsigned'($clog2(Depth + 1))
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input logic [     Width-1:0] push_data,
    input logic                  full,
    input logic                  pop,
    input logic [     Width-1:0] pop_data,
    input logic                  empty,
    input logic [CountWidth-1:0] count
);

  // Checks start one cycle after reset. rst_n disables them as well, because
  // this flop holds a random value until the first clock edge under reset.
  logic check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Handshake
  // ===========================================================================
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) push |-> !full)
  else $error("dh_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) pop |-> !empty)
  else $error("dh_fifo: pop while empty");

  // ===========================================================================
  // Count
  // ===========================================================================
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) count <= CountWidth'(Depth))
  else $error("dh_fifo: count past depth");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) 1'b1 |=> count == $past(
      count
  ) + CountWidth'($past(
      push && !full
  )) - CountWidth'($past(
      pop && !empty
  )))
  else $error("dh_fifo: count step");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) empty == (count == '0))
  else $error("dh_fifo: empty flag");

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) full == (count == CountWidth'(Depth)))
  else $error("dh_fifo: full flag");

  a_single_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   empty && push |=> !empty && pop_data == $past(
      push_data
  ))
  else $error("dh_fifo: first entry lost");

  // ===========================================================================
  // Order
  // ===========================================================================
  // The first push after the tagged entry leaves is tagged next, and the
  // entries ahead of it are counted down to its pop.
  logic                  push_en;
  logic                  pop_en;
  logic                  tag_valid_q;
  logic [     Width-1:0] tag_data_q;
  logic [CountWidth-1:0] tag_ahead_q;

  assign push_en = push && !full;
  assign pop_en  = pop && !empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
      tag_ahead_q <= '0;
    end else begin
      if (tag_valid_q && pop_en) begin
        tag_ahead_q <= tag_ahead_q - 1'b1;
        if (tag_ahead_q == '0) begin
          tag_valid_q <= 1'b0;
        end
      end
      if (!tag_valid_q && push_en) begin
        tag_valid_q <= 1'b1;
        tag_ahead_q <= count - CountWidth'(pop_en);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!tag_valid_q && push_en) begin
      tag_data_q <= push_data;
    end
  end

  a_tag_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) tag_valid_q |-> tag_ahead_q < count)
  else $error("dh_fifo: tagged entry lost");

  a_order_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   tag_valid_q && pop_en && tag_ahead_q == '0 |-> pop_data == tag_data_q)
  else $error("dh_fifo: entry out of order or changed");

endmodule

bind dh_fifo dh_fifo_chk #(
    .Depth(Depth),
    .Width(Width)
) u_fifo_chk (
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

// -----------------------------------------------------------------------------
// dh_mshr_queue.sv : queue taking several pushes per cycle
// -----------------------------------------------------------------------------
module dh_mshr_queue #(
    parameter int unsigned Depth      = 8,
    parameter int unsigned Width      = 8,
    parameter int unsigned NumPush    = 2,
    parameter int unsigned PtrWidth   = (Depth > 1) ? unsigned'($clog2(Depth)) : 1,
    parameter int unsigned CountWidth = unsigned'($clog2(Depth + 1))
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [   NumPush-1:0] push,
    input  logic [     Width-1:0] push_data  [NumPush],
    input  logic                  pop,
    output logic [     Width-1:0] pop_data,
    output logic [     Width-1:0] second_data,
    output logic                  empty,
    output logic [CountWidth-1:0] count
);

  // Three spare bits hold the push count and keep pointer sums from wrapping
  // before the range check
  localparam int unsigned SumWidth = PtrWidth + 3;

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic pop_en;
  logic [SumWidth-1:0] push_total;
  logic [Width-1:0] packed_data[NumPush];
  logic [PtrWidth-1:0] lane_ptr[NumPush];

  function automatic logic [PtrWidth-1:0] ptr_add(logic [PtrWidth-1:0] ptr,
                                                  logic [SumWidth-1:0] offset);
    logic [SumWidth-1:0] sum;
    sum = SumWidth'(ptr) + offset;
    if (sum >= SumWidth'(Depth)) begin
      sum = sum - SumWidth'(Depth);
    end
    return sum[PtrWidth-1:0];
  endfunction

  assign pop_en = pop && (count_q != '0);

  // ===========================================================================
  // Push packing
  // ===========================================================================
  // Pushes are packed into lanes, and lane k writes the entry k places past
  // the write pointer, so the entry decode depends on registers only.
  always_comb begin
    push_total = '0;
    for (int unsigned j = 0; j < NumPush; j++) begin
      packed_data[j] = '0;
    end
    for (int unsigned k = 0; k < NumPush; k++) begin
      for (int unsigned j = 0; j <= k; j++) begin
        if (push[k] && push_total == SumWidth'(j)) begin
          packed_data[j] = packed_data[j] | push_data[k];
        end
      end
      push_total = push_total + SumWidth'(push[k]);
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NumPush; j++) begin
      lane_ptr[j] = ptr_add(write_ptr_q, SumWidth'(j));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < NumPush; j++) begin
      if (push_total > SumWidth'(j)) begin
        mem_q[lane_ptr[j]] <= packed_data[j];
      end
    end
  end

  // ===========================================================================
  // Pointers and count
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= ptr_add(write_ptr_q, push_total);
      if (pop_en) begin
        read_ptr_q <= ptr_add(read_ptr_q, SumWidth'(1));
      end
      count_q <= CountWidth'(SumWidth'(count_q) + push_total - SumWidth'(pop_en));
    end
  end

  assign pop_data    = mem_q[read_ptr_q];
  assign second_data = mem_q[ptr_add(read_ptr_q, SumWidth'(1))];
  assign empty       = count_q == '0;
  assign count       = count_q;

endmodule

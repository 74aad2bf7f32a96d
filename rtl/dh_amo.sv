// -----------------------------------------------------------------------------
// dh_amo.sv : AXI5 atomic ALU, align, compute, place
// -----------------------------------------------------------------------------
module dh_amo
  import dh_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       data_amo_valid_d2,
    input  amo_op_t    data_amo_op_d2,
    input  line_data_t data_amo_line_d2,
    input  line_data_t data_amo_wdata_d2,
    output logic       amo_data_write_d4,
    output line_data_t amo_data_line_d4,
    output line_strb_t amo_data_strb_d4
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned ChunkBytes = 16;
  localparam int unsigned ChunkWidth = ChunkBytes * 8;
  localparam int unsigned ChunkIdxWidth = 2;
  localparam int unsigned ChunkOffWidth = 4;
  localparam int unsigned NumChunks = LineBytes / ChunkBytes;
  localparam int unsigned ValueWidth = 64;
  localparam int unsigned SizeWidth = 3;

  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [NumChunks-1:0][ChunkWidth-1:0] line_chunks_t;
  typedef logic [ValueWidth-1:0] value_t;
  typedef logic [ChunkBytes-1:0] chunk_strb_t;

  typedef struct packed {
    logic                       valid;
    amo_kind_e                  kind;
    amo_func_e                  func;
    logic                       big_endian;
    logic [SizeWidth-1:0]       size;
    logic [LineOffsetWidth-1:0] offset;
  } amo_ctl_t;

  typedef struct packed {
    logic                       valid;
    logic                       reorder;
    logic [SizeWidth-1:0]       size;
    logic [LineOffsetWidth-1:0] offset;
  } place_ctl_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Bytes of a value of 2**size bytes
  function automatic chunk_strb_t size_strb(logic [SizeWidth-1:0] size);
    chunk_strb_t strb;
    strb = '0;
    for (int unsigned index = 0; index < ChunkBytes; index++) begin
      strb[index] = (index < (1 << size));
    end
    return strb;
  endfunction

  function automatic chunk_t strb_to_mask(chunk_strb_t strb);
    chunk_t mask;
    for (int unsigned index = 0; index < ChunkBytes; index++) begin
      mask[index*8+:8] = {8{strb[index]}};
    end
    return mask;
  endfunction

  // Byte order reversal of the low 2**size bytes
  function automatic value_t reverse_bytes(value_t value, logic [SizeWidth-1:0] size);
    value_t reversed;
    reversed = '0;
    case (size)
      3'd0: reversed = value;
      3'd1: reversed[15:0] = {value[7:0], value[15:8]};
      3'd2: reversed[31:0] = {value[7:0], value[15:8], value[23:16], value[31:24]};
      default: begin
        for (int unsigned index = 0; index < 8; index++) begin
          reversed[index*8+:8] = value[(7-index)*8+:8];
        end
      end
    endcase
    return reversed;
  endfunction

  function automatic value_t extend(value_t value, logic [SizeWidth-1:0] size, logic sign);
    value_t extended;
    case (size)
      3'd0:    extended = {{56{sign && value[7]}}, value[7:0]};
      3'd1:    extended = {{48{sign && value[15]}}, value[15:0]};
      3'd2:    extended = {{32{sign && value[31]}}, value[31:0]};
      default: extended = value;
    endcase
    return extended;
  endfunction

  // ===========================================================================
  // D2 operand alignment
  // ===========================================================================
  logic         [    SizeWidth-1:0] size_d2;
  logic         [ChunkOffWidth-1:0] align_mask_d2;
  logic         [ChunkOffWidth-1:0] offset_d2;
  logic         [ChunkOffWidth-1:0] swap_offset_d2;
  logic         [ChunkIdxWidth-1:0] chunk_idx_d2;
  logic         [ChunkIdxWidth-1:0] other_idx_d2;
  logic                             arith_d2;
  logic                             sign_d2;
  chunk_t                           mask_d2;
  line_chunks_t                     line_chunks_d2;
  line_chunks_t                     wdata_chunks_d2;
  chunk_t                           old_chunk_d2;
  chunk_t                           data_chunk_d2;
  chunk_t                           other_chunk_d2;
  chunk_t                           old_shifted_d2;
  chunk_t                           data_shifted_d2;
  chunk_t                           swap_shifted_d2;
  value_t                           old_value_d2;
  value_t                           data_value_d2;

  amo_ctl_t                         ctl_d3_q;
  chunk_t                           old_d3_q;
  chunk_t                           operand_d3_q;
  chunk_t                           swap_d3_q;

  // Location size: AtomicCompare carries two values, so the location is half
  // the outbound size
  always_comb begin
    size_d2 = data_amo_op_d2.size;
    if (data_amo_op_d2.kind == AmoCompare) begin
      size_d2 = data_amo_op_d2.size - 1'b1;
    end
  end

  assign mask_d2         = strb_to_mask(size_strb(size_d2));
  assign chunk_idx_d2    = data_amo_op_d2.offset[LineOffsetWidth-1-:ChunkIdxWidth];
  assign align_mask_d2   = {ChunkOffWidth{1'b1}} << size_d2;
  assign offset_d2       = data_amo_op_d2.offset[ChunkOffWidth-1:0] & align_mask_d2;
  assign swap_offset_d2  = offset_d2 ^ (ChunkOffWidth'(1'b1) << size_d2);
  assign arith_d2        = (data_amo_op_d2.kind == AmoStore) || (data_amo_op_d2.kind == AmoLoad);
  assign sign_d2         = (data_amo_op_d2.func == AmoSmax) || (data_amo_op_d2.func == AmoSmin);

  // Chunk select
  assign line_chunks_d2  = line_chunks_t'(data_amo_line_d2);
  assign wdata_chunks_d2 = line_chunks_t'(data_amo_wdata_d2);
  assign old_chunk_d2    = line_chunks_d2[chunk_idx_d2];
  assign data_chunk_d2   = wdata_chunks_d2[chunk_idx_d2];
  assign other_idx_d2    = chunk_idx_d2 ^ ChunkIdxWidth'(1'b1);
  assign other_chunk_d2  = wdata_chunks_d2[other_idx_d2];

  // Right-justify. The compare value sits at the addressed half of the
  // outbound data and the swap value at the other half, which for a 16-byte
  // location is the neighbouring chunk.
  assign old_shifted_d2  = old_chunk_d2 >> {offset_d2, 3'b000};
  assign data_shifted_d2 = data_chunk_d2 >> {offset_d2, 3'b000};
  always_comb begin
    if (size_d2 == 3'd4) begin
      swap_shifted_d2 = other_chunk_d2;
    end else begin
      swap_shifted_d2 = data_chunk_d2 >> {swap_offset_d2, 3'b000};
    end
  end

  // Arithmetic operands in numeric order
  always_comb begin
    old_value_d2  = old_shifted_d2[ValueWidth-1:0];
    data_value_d2 = data_shifted_d2[ValueWidth-1:0];
    if (data_amo_op_d2.big_endian) begin
      old_value_d2  = reverse_bytes(old_value_d2, size_d2);
      data_value_d2 = reverse_bytes(data_value_d2, size_d2);
    end
    old_value_d2  = extend(old_value_d2, size_d2, sign_d2);
    data_value_d2 = extend(data_value_d2, size_d2, sign_d2);
  end

  // D3 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_d3_q <= '0;
    end else begin
      if (data_amo_valid_d2) begin
        ctl_d3_q.valid      <= 1'b1;
        ctl_d3_q.kind       <= data_amo_op_d2.kind;
        ctl_d3_q.func       <= data_amo_op_d2.func;
        ctl_d3_q.big_endian <= data_amo_op_d2.big_endian;
        ctl_d3_q.size       <= size_d2;
        ctl_d3_q.offset     <= {chunk_idx_d2, offset_d2};
      end else begin
        ctl_d3_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_amo_valid_d2) begin
      if (arith_d2) begin
        old_d3_q     <= ChunkWidth'(old_value_d2);
        operand_d3_q <= ChunkWidth'(data_value_d2);
      end else begin
        old_d3_q     <= old_shifted_d2 & mask_d2;
        operand_d3_q <= data_shifted_d2 & mask_d2;
      end
      swap_d3_q <= swap_shifted_d2 & mask_d2;
    end
  end

  // ===========================================================================
  // D3 ALU
  // ===========================================================================
  value_t     old_value_d3;
  value_t     operand_value_d3;
  value_t     arith_d3;
  logic       signed_less_d3;
  logic       unsigned_less_d3;
  chunk_t     result_d3;
  logic       write_d3;

  place_ctl_t ctl_d4_q;
  chunk_t     result_d4_q;
  logic       write_d4_q;

  assign old_value_d3     = old_d3_q[ValueWidth-1:0];
  assign operand_value_d3 = operand_d3_q[ValueWidth-1:0];
  assign signed_less_d3   = $signed(old_value_d3) < $signed(operand_value_d3);
  assign unsigned_less_d3 = old_value_d3 < operand_value_d3;

  always_comb begin
    case (ctl_d3_q.func)
      AmoAdd:  arith_d3 = old_value_d3 + operand_value_d3;
      AmoClr:  arith_d3 = old_value_d3 & ~operand_value_d3;
      AmoEor:  arith_d3 = old_value_d3 ^ operand_value_d3;
      AmoSet:  arith_d3 = old_value_d3 | operand_value_d3;
      AmoSmax: arith_d3 = signed_less_d3 ? operand_value_d3 : old_value_d3;
      AmoSmin: arith_d3 = signed_less_d3 ? old_value_d3 : operand_value_d3;
      AmoUmax: arith_d3 = unsigned_less_d3 ? operand_value_d3 : old_value_d3;
      AmoUmin: arith_d3 = unsigned_less_d3 ? old_value_d3 : operand_value_d3;
      default: arith_d3 = '0;
    endcase
  end

  always_comb begin
    write_d3 = 1'b1;
    case (ctl_d3_q.kind)
      AmoStore: result_d3 = ChunkWidth'(arith_d3);
      AmoLoad:  result_d3 = ChunkWidth'(arith_d3);
      AmoSwap:  result_d3 = operand_d3_q;
      AmoCompare: begin
        result_d3 = swap_d3_q;
        write_d3  = (old_d3_q == operand_d3_q);
      end
      default:  result_d3 = '0;
    endcase
  end

  // D4 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_d4_q   <= '0;
      write_d4_q <= 1'b0;
    end else begin
      if (ctl_d3_q.valid) begin
        ctl_d4_q.valid <= 1'b1;
        ctl_d4_q.reorder <= ctl_d3_q.big_endian &&
                            ((ctl_d3_q.kind == AmoStore) || (ctl_d3_q.kind == AmoLoad));
        ctl_d4_q.size <= ctl_d3_q.size;
        ctl_d4_q.offset <= ctl_d3_q.offset;
        write_d4_q <= write_d3;
      end else begin
        ctl_d4_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_d3_q.valid) begin
      result_d4_q <= result_d3;
    end
  end

  // ===========================================================================
  // D4 placement
  // ===========================================================================
  chunk_t      ordered_d4;
  chunk_t      placed_d4;
  chunk_strb_t chunk_strb_d4;

  always_comb begin
    ordered_d4 = result_d4_q & strb_to_mask(size_strb(ctl_d4_q.size));
    if (ctl_d4_q.reorder) begin
      ordered_d4 = ChunkWidth'(reverse_bytes(ordered_d4[ValueWidth-1:0], ctl_d4_q.size));
    end
  end

  assign placed_d4         = ordered_d4 << {ctl_d4_q.offset[ChunkOffWidth-1:0], 3'b000};
  assign chunk_strb_d4     = size_strb(ctl_d4_q.size) << ctl_d4_q.offset[ChunkOffWidth-1:0];

  // Replicate across the line, the strobes pick the chunk
  assign amo_data_line_d4  = {NumChunks{placed_d4}};
  assign amo_data_write_d4 = ctl_d4_q.valid && write_d4_q;

  always_comb begin
    amo_data_strb_d4 = '0;
    if (amo_data_write_d4) begin
      amo_data_strb_d4 = LineBytes'(chunk_strb_d4) <<
          {ctl_d4_q.offset[LineOffsetWidth-1:ChunkOffWidth], ChunkOffWidth'(0)};
    end
  end

endmodule

// -----------------------------------------------------------------------------
// amo_model_pkg.sv : AXI5 atomic reference model on byte arrays
// -----------------------------------------------------------------------------
package amo_model_pkg;
  import dh_pkg::*;

  typedef logic [7:0] byte_t;
  typedef byte_t line_bytes_t[LineBytes];

  typedef struct {
    line_data_t new_line;
    line_strb_t location;
    bit         written;
  } amo_result_t;

  function automatic line_bytes_t to_bytes(line_data_t line);
    line_bytes_t bytes;
    for (int index = 0; index < LineBytes; index++) begin
      bytes[index] = line[index*8+:8];
    end
    return bytes;
  endfunction

  function automatic line_data_t from_bytes(line_bytes_t bytes);
    line_data_t line;
    for (int index = 0; index < LineBytes; index++) begin
      line[index*8+:8] = bytes[index];
    end
    return line;
  endfunction

  // Location size in bytes: AtomicCompare sends compare and swap values
  function automatic int location_bytes(amo_kind_e kind, logic [2:0] size);
    return (kind == AmoCompare) ? (1 << size) / 2 : (1 << size);
  endfunction

  // Numeric value of count bytes at addr in the given byte order
  function automatic longint unsigned read_value(line_bytes_t bytes, int addr, int count,
                                                 bit big_endian);
    longint unsigned value = 0;
    for (int index = 0; index < count; index++) begin
      int significance = big_endian ? count - 1 - index : index;
      value |= longint'(bytes[addr+index]) << (8 * significance);
    end
    return value;
  endfunction

  function automatic void write_value(ref line_bytes_t bytes, input int addr, input int count,
                                      input bit big_endian, input longint unsigned value);
    for (int index = 0; index < count; index++) begin
      int significance = big_endian ? count - 1 - index : index;
      bytes[addr+index] = byte_t'(value >> (8 * significance));
    end
  endfunction

  function automatic longint signed as_signed(longint unsigned value, int count);
    int unused_bits = 64 - 8 * count;
    return longint'(value << unused_bits) >>> unused_bits;
  endfunction

  // ===========================================================================
  // The operation, as AXI5 defines it
  // ===========================================================================
  function automatic amo_result_t amo_apply(amo_op_t op, line_data_t mem_line,
                                            line_data_t wdata_line);
    amo_result_t     result;
    line_bytes_t     mem;
    line_bytes_t     wdata;
    int              count;
    int              addr;
    longint unsigned old_value;
    longint unsigned operand;
    longint unsigned new_value;
    longint unsigned size_mask;

    mem             = to_bytes(mem_line);
    wdata           = to_bytes(wdata_line);
    count           = location_bytes(op.kind, op.size);
    addr            = int'(op.offset);
    result.written  = 1'b1;
    result.location = '0;
    for (int index = 0; index < count; index++) begin
      result.location[addr+index] = 1'b1;
    end

    case (op.kind)
      AmoSwap: begin
        for (int index = 0; index < count; index++) begin
          mem[addr+index] = wdata[addr+index];
        end
      end

      AmoCompare: begin
        // The compare value lies at the addressed half of the outbound data,
        // the swap value at the other half
        int base = addr - (addr % (2 * count));
        int swap = (addr == base) ? base + count : base;
        bit equal = 1'b1;
        for (int index = 0; index < count; index++) begin
          if (mem[addr+index] != wdata[addr+index]) begin
            equal = 1'b0;
          end
        end
        if (equal) begin
          for (int index = 0; index < count; index++) begin
            mem[addr+index] = wdata[swap+index];
          end
        end
        result.written = equal;
      end

      default: begin
        old_value = read_value(mem, addr, count, op.big_endian);
        operand   = read_value(wdata, addr, count, op.big_endian);
        size_mask = (count == 8) ? '1 : ((64'd1 << (8 * count)) - 1);
        case (op.func)
          AmoAdd: new_value = (old_value + operand) & size_mask;
          AmoClr: new_value = old_value & ~operand;
          AmoEor: new_value = old_value ^ operand;
          AmoSet: new_value = old_value | operand;
          AmoSmax:
          new_value = (as_signed(old_value, count) > as_signed(operand, count)) ? old_value :
              operand;
          AmoSmin:
          new_value = (as_signed(old_value, count) < as_signed(operand, count)) ? old_value :
              operand;
          AmoUmax: new_value = (old_value > operand) ? old_value : operand;
          default: new_value = (old_value < operand) ? old_value : operand;
        endcase
        write_value(mem, addr, count, op.big_endian, new_value);
      end
    endcase

    result.new_line = from_bytes(mem);
    return result;
  endfunction

  // ===========================================================================
  // Random operation
  // ===========================================================================
  function automatic amo_op_t random_op();
    amo_op_t op;
    int      count;
    op.kind       = amo_kind_e'($urandom_range(0, 3));
    op.func       = amo_func_e'($urandom_range(0, 7));
    op.big_endian = 1'($urandom_range(0, 1));
    op.size       = (op.kind == AmoCompare) ? 3'($urandom_range(1, 5)) : 3'($urandom_range(0, 3));
    count         = location_bytes(op.kind, op.size);
    op.offset     = 6'($urandom_range(0, LineBytes / count - 1) * count);
    return op;
  endfunction

  // Random value with a bias to the corners that min, max and add care about
  function automatic longint unsigned corner_value();
    case ($urandom_range(
        0, 7
    ))
      0: return 64'd0;
      1: return '1;
      2: return 64'h8080_8080_8080_8080;
      3: return 64'h7f7f_7f7f_7f7f_7f7f;
      4: return 64'h0000_0000_0000_0001;
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int word = 0; word < LineWidth / 64; word++) begin
      line[word*64+:64] = corner_value();
    end
    return line;
  endfunction

  // Make AtomicCompare find its compare value in memory half of the time
  function automatic void bias_compare(amo_kind_e kind, logic [2:0] size, logic [5:0] offset,
                                       line_data_t mem_line, ref line_data_t wdata_line);
    int count = location_bytes(kind, size);
    if ((kind == AmoCompare) && ($urandom_range(0, 1) == 1)) begin
      for (int index = 0; index < count; index++) begin
        wdata_line[(int'(offset)+index)*8+:8] = mem_line[(int'(offset)+index)*8+:8];
      end
    end
  endfunction

endpackage

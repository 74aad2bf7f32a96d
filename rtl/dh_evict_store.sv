// -----------------------------------------------------------------------------
// dh_evict_store.sv : per-bank line stores for D2H Data
// -----------------------------------------------------------------------------
module dh_evict_store
  import dh_pkg::*;
#(
    localparam int unsigned BufferIdxWidth = EvictIdxWidth + 2
) (
    input logic clk,
    input logic rst_n,

    // lines from D3, one per bank
    input evict_line_t data_evict_line_d4 [NumBanks],
    input line_data_t  data_evict_data_d4 [NumBanks],
    input line_strb_t  data_evict_strb_d4 [NumBanks],
    input snoop_idx_t  snoop_line_idx     [NumBanks],

    // read of one store
    input  logic                      read_valid,
    input  logic [BufferIdxWidth-1:0] read_idx,
    input  logic [     BankWidth-1:0] read_bank,
    output line_data_t                read_line,
    output line_strb_t                read_strb
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned Depth = 1 << BufferIdxWidth;
  localparam int unsigned Width = LineWidth + LineBytes;

  typedef logic [BufferIdxWidth-1:0] buffer_idx_t;
  typedef logic [Width-1:0] store_word_t;

  // ===========================================================================
  // Buffer index of each line
  // ===========================================================================
  // Eviction entries, snoop data entries and pull slots share one index space
  buffer_idx_t write_idx  [NumBanks];
  store_word_t write_word [NumBanks];
  store_word_t read_word  [NumBanks];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      unique case (data_evict_line_d4[b].kind)
        EvictLineSnoop: write_idx[b] = {2'b01, snoop_line_idx[b]};
        EvictLinePull:  write_idx[b] = {1'b1, data_evict_line_d4[b].pull};
        default:        write_idx[b] = {2'b00, data_evict_line_d4[b].evict};
      endcase
      write_word[b] = {
        (data_evict_line_d4[b].kind == EvictLinePull) ? data_evict_strb_d4[b] : '1,
        data_evict_data_d4[b]
      };
    end
  end

  // ===========================================================================
  // Stores
  // ===========================================================================
  // Each store reads at its own registered copy of the index, a cycle after
  // the grant, so the grant logic drives a few flops instead of every macro
  // address pin.
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic        read_enable;
    logic        read_enable_q;
    buffer_idx_t read_idx_q;

    assign read_enable = read_valid && read_bank == BankWidth'(b);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_enable_q <= 1'b0;
      end else begin
        read_enable_q <= read_enable;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_idx_q <= read_idx;
      end
    end

    dh_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk  (clk),
        .re   (read_enable_q),
        .raddr(read_idx_q),
        .rdata(read_word[b]),
        .we   (data_evict_line_d4[b].valid),
        .waddr(write_idx[b]),
        .wdata(write_word[b]),
        .wmask('1)
    );
  end

  // ===========================================================================
  // Read select
  // ===========================================================================
  logic                 address_valid_q;
  logic [BankWidth-1:0] address_bank_q;
  logic [BankWidth-1:0] read_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_valid_q <= 1'b0;
    end else begin
      address_valid_q <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      address_bank_q <= read_bank;
    end
    if (address_valid_q) begin
      read_bank_q <= address_bank_q;
    end
  end

  assign read_line = read_word[read_bank_q][LineWidth-1:0];
  assign read_strb = read_word[read_bank_q][Width-1:LineWidth];

endmodule

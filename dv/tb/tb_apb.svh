// -----------------------------------------------------------------------------
// tb_apb.svh : APB4 requester for register access
// -----------------------------------------------------------------------------
class apb_agent;
  virtual tb_apb_if vif;
  int               half_period;
  logic [3:0]       write_strobe = 4'hf;

  function new(virtual tb_apb_if vif, int half_period);
    this.vif         = vif;
    this.half_period = half_period;
  endfunction

  function void reset();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  task access (bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
               output logic slverr);
    int waited = 0;
    @(negedge vif.clk);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = wdata;
    vif.pstrb   = write ? write_strobe : 4'h0;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    forever begin
      // sample just before the rising edge
      #(HalfPeriodTb - 1);
      if (vif.pready === 1'b1) break;
      waited++;
      if (waited > 1000) $fatal(1, "APB access to 0x%0h never completed", addr);
      @(negedge vif.clk);
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    @(negedge vif.clk);
    reset();
  endtask

  task write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused_data;
    logic        unused_err;
    access (1, addr, data, unused_data, unused_err);
  endtask

  task read(logic [11:0] addr, output logic [31:0] data);
    logic unused_err;
    access (0, addr, '0, data, unused_err);
  endtask
endclass

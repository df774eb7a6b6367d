// APB4 requester with one transfer at a time.
class fy_apb_master;
  virtual fy_apb_if vif;
  bit busy;
  int unsigned timeout_cycles = 64;

  function new(virtual fy_apb_if vif);
    this.vif = vif;
    busy = 0;
  endfunction

  function void drive_idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Setup phase from the next falling edge, so the first rising edge after
  // the call samples it. Returns 0 when the transfer did not complete.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                          output bit ok);
    int unsigned cycles;
    while (busy) @(negedge vif.pclk);
    busy = 1;
    ok = 0;
    rdata = '0;
    slverr = 0;
    @(negedge vif.pclk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = 3'b000;
    @(negedge vif.pclk);
    vif.penable = 1'b1;
    cycles = 0;
    do begin
      @(negedge vif.pclk);
      cycles++;
    end while (!vif.done_q && vif.presetn === 1'b1 && cycles < timeout_cycles);
    if (vif.done_q) begin
      ok = 1;
      rdata = vif.rdata_q;
      slverr = vif.slverr_q;
    end else begin
      fy_tb_log::error("apb", $sformatf("%s %03h did not complete", write ? "write" : "read", addr
                       ));
    end
    drive_idle();
    busy = 0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit slverr,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit ok;
    transfer(1, addr, data, strb, unused, slverr, ok);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    bit ok;
    transfer(0, addr, '0, 4'h0, data, slverr, ok);
  endtask
endclass

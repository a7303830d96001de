// APB4 requester for register reads and writes

class chx_apb_driver;
  virtual chx_apb_if apb;
  int                timeout = 20000;

  function new(virtual chx_apb_if apb);
    this.apb = apb;
  endfunction

  task transfer(bit write, bit [`CHX_APB_ADDR_W-1:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr);
    int waited = 0;
    @(negedge apb.clk);
    apb.psel    = 1;
    apb.penable = 0;
    apb.pwrite  = write;
    apb.paddr   = addr;
    apb.pwdata  = wdata;
    apb.pstrb   = write ? 4'hf : 4'h0;
    @(negedge apb.clk);
    apb.penable = 1;
    while (!apb.pready) begin
      @(negedge apb.clk);
      waited++;
      if (waited > timeout) begin
        chx_log::error($sformatf("APB %s %h gets no PREADY", write ? "write" : "read", addr));
        break;
      end
    end
    rdata  = apb.prdata;
    slverr = apb.pslverr;
    @(negedge apb.clk);
    apb.psel    = 0;
    apb.penable = 0;
  endtask

  task read(bit [`CHX_APB_ADDR_W-1:0] addr, output bit [31:0] data);
    bit err;
    transfer(0, addr, 0, data, err);
    if (err) chx_log::error($sformatf("APB read %h answered with PSLVERR", addr));
  endtask

  task write(bit [`CHX_APB_ADDR_W-1:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit err;
    transfer(1, addr, data, unused, err);
    if (err) chx_log::error($sformatf("APB write %h answered with PSLVERR", addr));
  endtask
endclass

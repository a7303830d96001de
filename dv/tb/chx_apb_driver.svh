// APB4 requester for register reads and writes

`include "chx_reg_model.svh"

class chx_apb_driver;
  virtual chx_apb_if apb;
  int                timeout                                                      = 20000;
  int                waited;  // wait states of the last transfer
  longint unsigned   done_cycle;  // cycle whose edge completed the last transfer

  function new(virtual chx_apb_if apb);
    this.apb = apb;
  endfunction

  static function bit [`CHX_APB_ADDR_W-1:0] addr_of(int slice, int offset);
    return `CHX_APB_ADDR_W'((slice << 12) | (offset & 'hfff));
  endfunction

  // Access phase held until PREADY; setup starts at the next falling edge unless now is set
  task transfer(bit write, bit [`CHX_APB_ADDR_W-1:0] addr, bit [31:0] wdata,
                output bit [31:0] rdata, output bit slverr, input bit [3:0] strb = 4'hf,
                input bit now = 0);
    waited = 0;
    if (!now) @(negedge apb.clk);
    apb.psel    = 1;
    apb.penable = 0;
    apb.pwrite  = write;
    apb.paddr   = addr;
    apb.pwdata  = wdata;
    apb.pstrb   = write ? strb : 4'h0;
    @(negedge apb.clk);
    apb.penable = 1;
    // PSLVERR depends on PENABLE, so the completer's outputs are taken at the clock edge that ends
    // the access phase, never in the time step that raised PENABLE
    @(posedge apb.clk);
    while (!apb.pready) begin
      waited++;
      if (waited > timeout) begin
        chx_log::error($sformatf("APB %s %h gets no PREADY", write ? "write" : "read", addr));
        break;
      end
      @(posedge apb.clk);
    end
    rdata = apb.prdata;
    slverr = apb.pslverr;
    done_cycle = chx_log::cycle;
    @(negedge apb.clk);
    apb.psel    = 0;
    apb.penable = 0;
  endtask

  task read(bit [`CHX_APB_ADDR_W-1:0] addr, output bit [31:0] data);
    bit err;
    transfer(0, addr, 0, data, err);
    if (err) chx_log::error($sformatf("APB read %h answered with PSLVERR", addr));
  endtask

  task write(bit [`CHX_APB_ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    bit [31:0] unused;
    bit err;
    transfer(1, addr, data, unused, err, strb);
    if (err) chx_log::error($sformatf("APB write %h answered with PSLVERR", addr));
  endtask

  task read_reg(int slice, int offset, output bit [31:0] data);
    read(addr_of(slice, offset), data);
  endtask

  task write_reg(int slice, int offset, bit [31:0] data, bit [3:0] strb = 4'hf);
    write(addr_of(slice, offset), data, strb);
  endtask

  // Setup phase in the first cycle after reset ends: PSEL rises with rst_n, and the first clock
  // edge with rst_n high must see the setup phase at the port
  bit first_setup_seen;

  task transfer_after_reset(bit write, bit [`CHX_APB_ADDR_W-1:0] addr, bit [31:0] wdata,
                            output bit [31:0] rdata, output bit slverr);
    first_setup_seen = 0;
    @(posedge apb.rst_n);
    fork
      begin
        @(posedge apb.clk);
        first_setup_seen = apb.rst_n && apb.psel && !apb.penable && apb.paddr == addr && apb.pwrite == write;
      end
    join_none
    transfer(write, addr, wdata, rdata, slverr, 4'hf, 1);
    if (!first_setup_seen) chx_log::error("APB setup phase not in the first cycle after reset");
  endtask
endclass

// APB4 master tasks of the companion gate-level benches, included in each bench's module: they
// drive psel_i .. pstrb_i, set the bench's exp_pready, exp_pslverr, exp_prdata and prdata_given
// for the setup and access edges, and run the bench's tick() and idle(); GAP_CLKS idle clocks
// follow each transfer.
task automatic apb_setup(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                         input bit refused, input logic [31:0] rdata);
  psel_i = 1'b1;
  penable_i = 1'b0;
  pwrite_i = write;
  paddr_i = addr;
  // A read's write data are unknown (APB4 drives them in writes only), its strobes 0 (APB4)
  pwdata_i = write ? wdata : 'x;
  pstrb_i = write ? 4'hF : 4'h0;
  exp_pready = 1'b1;
  exp_pslverr = refused;
  // Read data, or 0 on a refusal; a write's accepted access phase leaves it unspecified
  prdata_given = !write || refused;
  exp_prdata = (write || refused) ? '0 : rdata;
  tick();
  penable_i = 1'b1;
  exp_pready = 1'b0;
  exp_pslverr = 1'b0;
  exp_prdata = '0;
  prdata_given = 1'b1;
endtask

// Between transfers only psel_i and penable_i are known: the block must not use the rest
// (pprot_i, which the block ignores, stays unknown throughout)
task automatic apb_bus_idle();
  psel_i = 1'b0;
  penable_i = 1'b0;
  pwrite_i = 1'bx;
  paddr_i = 'x;
  pwdata_i = 'x;
  pstrb_i = 'x;
endtask

task automatic apb_access();
  tick();
  apb_bus_idle();
  idle(GAP_CLKS);
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata, input bit refused);
  apb_setup(1'b1, addr, wdata, refused, '0);
  apb_access();
endtask

task automatic apb_read(input logic [11:0] addr, input logic [31:0] rdata);
  apb_setup(1'b0, addr, '0, 1'b0, rdata);
  apb_access();
endtask

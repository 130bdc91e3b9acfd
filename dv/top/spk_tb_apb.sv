// ============================================================================
// spk_tb_apb.sv : firmware APB master
// ============================================================================
module spk_tb_apb
  import spk_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int timeout = 2000;

  // --------------------------------------------------------------------------
  // Bus drive
  // --------------------------------------------------------------------------
  // transfer() sets the values for the bus just after a rising edge, and this
  // process puts them on the bus at the falling edge, so that the design
  // samples them at the next rising edge as it would a nonblocking assignment.
  // Nonblocking assignments in the task itself would be copied to every call
  // site of the tests, and each copy costs the simulator a check at every edge.
  logic        sel_next = 0;
  logic        enable_next = 0;
  logic        write_next = 0;
  logic [15:0] addr_next = 0;
  logic [31:0] data_next = 0;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
  end

  always @(negedge clk) begin
    psel    = sel_next;
    penable = enable_next;
    pwrite  = write_next;
    paddr   = addr_next;
    pwdata  = data_next;
  end

  // now = 1 starts the setup phase in the current cycle, for an access
  // offered in the first cycle after a reset
  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                          output logic [31:0] rdata, output logic error, input bit now = 0);
    int waited;
    if (!now) @(posedge clk);
    sel_next    = 1;
    enable_next = 0;
    write_next  = write;
    addr_next   = addr;
    data_next   = data;
    @(posedge clk);
    enable_next = 1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < timeout);
    check(pready, $sformatf("APB access to %04x never ready", addr));
    rdata = prdata;
    error = pslverr;
    sel_next    = 0;
    enable_next = 0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    transfer(1, addr, data, unused, error);
    check(!error, $sformatf("APB write to %04x got PSLVERR", addr));
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    logic error;
    transfer(0, addr, 0, data, error);
    check(!error, $sformatf("APB read of %04x got PSLVERR", addr));
  endtask

endmodule

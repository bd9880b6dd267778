// APB4 master with blocking read and write tasks
`timescale 1ns / 1ps

module bz_tb_apb_master (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int wait_limit = 100000;
  bit busy = 0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // The bus is dropped shortly after an edge unless a new access has started at
  // that edge. Dropping it with a nonblocking write at the end of the task met
  // the next task's setup write in the same time step, and Verilator let the
  // older write win.
  always @(posedge clk) begin
    #0.2;
    if (!busy) begin
      psel    <= 1'b0;
      penable <= 1'b0;
      pwrite  <= 1'b0;
    end
  end

  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit err);
    int waited;

    // setup phase
    busy = 1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? wdata : 32'hx;
    pstrb   <= write ? 4'hf : 4'h0;
    pprot   <= 3'b000;
    @(posedge clk);

    // access phase, extended while pready is low
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > wait_limit)
        $fatal(1, "[apb] no pready for %0d cycles at address 0x%03h", wait_limit, addr);
    end while (!pready);
    rdata = prdata;
    err   = pslverr;
    busy  = 0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    access (1'b1, addr, data, unused, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    access (1'b0, addr, 32'h0, data, err);
  endtask

  // Drop the bus when the caller is killed by a reset.
  task automatic abort();
    busy = 0;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

endmodule

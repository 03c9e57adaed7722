// ============================================================================
// jlb_tb_apb_driver.sv
// APB4 manager with blocking read and write tasks
// ============================================================================

`timescale 1ns / 1ps

module jlb_tb_apb_driver (
    input  logic        clk,
    output logic        apb_psel,
    output logic        apb_penable,
    output logic        apb_pwrite,
    output logic [11:0] apb_paddr,
    output logic [31:0] apb_pwdata,
    output logic [ 3:0] apb_pstrb,
    output logic [ 2:0] apb_pprot,
    input  logic [31:0] apb_prdata,
    input  logic        apb_pready,
    input  logic        apb_pslverr
);

  localparam int unsigned ReadyTimeout = 1000;

  int unsigned transfers;
  int unsigned timeouts;
  semaphore    bus = new(1);

  // Request from the calling thread to the bus thread
  bit          request;
  logic        request_write;
  logic [11:0] request_address;
  logic [31:0] request_wdata;
  logic [31:0] response_rdata;
  logic        response_slverr;

  initial begin
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    apb_pstrb   = '0;
    apb_pprot   = '0;
  end

  // Every bus signal is driven from this one thread, with the idle drive
  // placed ahead of the setup drive. A transfer that ends and one that starts
  // in the same time step both schedule PSEL, and Verilator commits such
  // updates in code order rather than in the order they ran.
  initial begin
    int unsigned wait_cycles;

    forever begin
      apb_psel    <= 1'b0;
      apb_penable <= 1'b0;
      wait (request);
      apb_psel    <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite  <= request_write;
      apb_paddr   <= request_address;
      apb_pwdata  <= request_wdata;
      apb_pstrb   <= request_write ? 4'hF : 4'h0;
      apb_pprot   <= 3'b000;
      @(posedge clk);
      apb_penable <= 1'b1;
      @(posedge clk);
      wait_cycles = 0;
      while (!apb_pready && wait_cycles < ReadyTimeout) begin
        @(posedge clk);
        wait_cycles++;
      end
      if (!apb_pready) timeouts++;
      response_rdata  = apb_prdata;
      response_slverr = apb_pslverr;
      transfers++;
      request = 1'b0;
    end
  end

  // Setup phase starts at the rising edge after the call, so a call made
  // right after an edge puts PSEL up in that same cycle.
  task automatic transfer(input logic write, input logic [11:0] address, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic slverr);
    /*verilator no_inline_task*/
    // Stimulus threads of the testbench share the bus
    bus.get(1);
    request_write   = write;
    request_address = address;
    request_wdata   = wdata;
    request         = 1'b1;
    wait (!request);
    rdata  = response_rdata;
    slverr = response_slverr;
    bus.put(1);
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data);
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    logic        slverr;
    transfer(1'b1, address, data, rdata, slverr);
    if (slverr) $error("APB write 0x%03h = 0x%08h answered PSLVERR", address, data);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data);
    /*verilator no_inline_task*/
    logic slverr;
    transfer(1'b0, address, 32'h0, data, slverr);
    if (slverr) $error("APB read 0x%03h answered PSLVERR", address);
  endtask

endmodule

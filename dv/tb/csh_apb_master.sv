// ============================================================================
// csh_apb_master.sv
// APB master driver for the firmware port
// ============================================================================

`timescale 1ns / 1ps

module csh_apb_master
  import csh_tb_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n_next,

  output logic        psel = 1'b0,
  output logic        penable = 1'b0,
  output logic        pwrite,
  output logic [11:0] paddr,
  output logic [31:0] pwdata,
  input  logic        pready,
  input  logic [31:0] prdata,
  input  logic        pslverr
);

  csh_tb_rng rng = new("apb_master");

  int unsigned idle_gap_pct   = 0;
  int unsigned response_limit = 2000;

  // --------------------------------------------------------------------------
  // Requests and responses
  // --------------------------------------------------------------------------
  csh_reg_port        port = new("APB");
  csh_reg_port::req_t current;
  bit                 busy;
  int unsigned        wait_cycles;

  task automatic write(input bit [11:0] addr, input bit [31:0] data);
    port.write(addr, data);
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data);
    port.read(addr, data);
  endtask

  function automatic int unsigned post(bit write, bit [11:0] addr, bit [31:0] data);
    return port.post(write, addr, data, 4'hF);
  endfunction

  // --------------------------------------------------------------------------
  // Setup and access phases
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n_next) begin
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= '0;
      pwdata <= '0;
      if (busy) port.finish(current.ticket, 32'h0, 2'b11);
      busy = 1'b0;
    end else if (!busy) begin
      if (port.requests.size() != 0 && !(idle_gap_pct != 0 && (rng.next() % 100) < idle_gap_pct)) begin
        current = port.requests.pop_front();
        psel <= 1'b1;
        penable <= 1'b0;
        pwrite <= current.write;
        paddr <= current.addr[11:0];
        pwdata <= current.write ? current.data : 32'h0;
        busy = 1'b1;
        wait_cycles = 0;
      end
    end else if (!penable) begin
      penable <= 1'b1;
    end else if (pready) begin
      port.finish(current.ticket, prdata, pslverr ? 2'b10 : 2'b00);
      psel <= 1'b0;
      penable <= 1'b0;
      busy = 1'b0;
    end else begin
      wait_cycles++;
      if (wait_cycles == response_limit)
        tb_error($sformatf("APB %s at %h has no PREADY after %0d cycles",
                           current.write ? "write" : "read", current.addr, response_limit));
    end
  end

endmodule

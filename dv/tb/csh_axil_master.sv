// ============================================================================
// csh_axil_master.sv
// AXI4-Lite master driver for BAR0
// ============================================================================

`timescale 1ns / 1ps

module csh_axil_master
  import csh_tb_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n_next,

  output logic        awvalid = 1'b0,
  input  logic        awready,
  output logic [13:0] awaddr,
  output logic        wvalid = 1'b0,
  input  logic        wready,
  output logic [31:0] wdata,
  output logic [3:0]  wstrb,
  input  logic        bvalid,
  output logic        bready = 1'b0,
  input  logic [1:0]  bresp,
  output logic        arvalid = 1'b0,
  input  logic        arready,
  output logic [13:0] araddr,
  input  logic        rvalid,
  output logic        rready = 1'b0,
  input  logic [31:0] rdata,
  input  logic [1:0]  rresp
);

  csh_tb_rng rng = new("axil_master");

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int unsigned skew_pct       = 0;
  int unsigned resp_gap_pct   = 0;
  int unsigned response_limit = 20000;

  // --------------------------------------------------------------------------
  // Requests and responses
  // --------------------------------------------------------------------------
  csh_reg_port port = new("BAR0");

  typedef enum int {ST_IDLE, ST_WRITE, ST_WRESP, ST_READ, ST_RRESP} state_t;
  state_t               state;
  csh_reg_port::req_t   current;
  bit                   aw_done;
  bit                   w_done;
  int unsigned          wait_cycles;

  task automatic write(input bit [13:0] addr, input bit [31:0] data);
    port.write(addr, data);
  endtask

  task automatic read(input bit [13:0] addr, output bit [31:0] data);
    port.read(addr, data);
  endtask

  task automatic write_strb(input bit [13:0] addr, input bit [31:0] data, input bit [3:0] strb,
                            output bit [1:0] resp);
    bit [31:0] unused;
    port.access(1'b1, addr, data, strb, unused, resp);
  endtask

  function automatic int unsigned post(bit write, bit [13:0] addr, bit [31:0] data);
    return port.post(write, addr, data, 4'hF);
  endfunction

  // --------------------------------------------------------------------------
  // Channel process
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n_next) begin
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      arvalid <= 1'b0;
      bready <= 1'b0;
      rready <= 1'b0;
      awaddr <= '0;
      araddr <= '0;
      wdata <= '0;
      wstrb <= '0;

      // Release callers of accesses that the reset dropped
      if (state != ST_IDLE) port.finish(current.ticket, 32'h0, 2'b11);
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (port.requests.size() != 0) begin
            current = port.requests.pop_front();
            wait_cycles = 0;
            if (current.write) begin
              awaddr <= current.addr;
              wdata <= current.data;
              wstrb <= current.strb;
              aw_done = 1'b0;
              w_done = 1'b0;
              if (skew_pct != 0 && (rng.next() % 100) < skew_pct) begin
                if (rng.next() % 2) awvalid <= 1'b1;
                else wvalid <= 1'b1;
              end else begin
                awvalid <= 1'b1;
                wvalid <= 1'b1;
              end
              state <= ST_WRITE;
            end else begin
              araddr <= current.addr;
              arvalid <= 1'b1;
              state <= ST_READ;
            end
          end
        end
        ST_WRITE: begin
          if (awvalid && awready) begin
            awvalid <= 1'b0;
            aw_done = 1'b1;
          end
          if (wvalid && wready) begin
            wvalid <= 1'b0;
            w_done = 1'b1;
          end
          if (!aw_done && !awvalid) awvalid <= 1'b1;
          if (!w_done && !wvalid) wvalid <= 1'b1;
          if (aw_done && w_done) begin
            bready <= !(resp_gap_pct != 0 && (rng.next() % 100) < resp_gap_pct);
            state <= ST_WRESP;
          end
        end
        ST_WRESP: begin
          if (bvalid && bready) begin
            bready <= 1'b0;
            port.finish(current.ticket, 32'h0, bresp);
            state <= ST_IDLE;
          end else begin
            bready <= !(resp_gap_pct != 0 && (rng.next() % 100) < resp_gap_pct);
          end
        end
        ST_READ: begin
          if (arvalid && arready) begin
            arvalid <= 1'b0;
            rready <= !(resp_gap_pct != 0 && (rng.next() % 100) < resp_gap_pct);
            state <= ST_RRESP;
          end
        end
        ST_RRESP: begin
          if (rvalid && rready) begin
            rready <= 1'b0;
            port.finish(current.ticket, rdata, rresp);
            state <= ST_IDLE;
          end else begin
            rready <= !(resp_gap_pct != 0 && (rng.next() % 100) < resp_gap_pct);
          end
        end
        default: state <= ST_IDLE;
      endcase

      if (state != ST_IDLE) begin
        wait_cycles++;
        if (wait_cycles == response_limit)
          tb_error($sformatf("BAR0 %s at %h has no response after %0d cycles",
                             current.write ? "write" : "read", current.addr, response_limit));
      end
    end
  end

endmodule

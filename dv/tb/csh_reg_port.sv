// ============================================================================
// csh_reg_port.sv
// Request queue behind a register bus master
// ============================================================================

`timescale 1ns / 1ps

class csh_reg_port;

  typedef struct {
    int unsigned ticket;
    bit          write;
    bit [31:0]   addr;
    bit [31:0]   data;
    bit [3:0]    strb;
  } req_t;

  string           name;
  req_t            requests[$];
  int unsigned     next_ticket;
  bit [31:0]       resp_data[int unsigned];
  bit [1:0]        resp_code[int unsigned];
  longint unsigned accesses;

  function new(string port_name);
    name = port_name;
    next_ticket = 1;
  endfunction

  // Queue an access and return its ticket without waiting
  function int unsigned post(bit write, bit [31:0] addr, bit [31:0] data, bit [3:0] strb);
    req_t req;
    req.ticket = next_ticket++;
    req.write = write;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    requests.push_back(req);
    return req.ticket;
  endfunction

  function void finish(int unsigned ticket, bit [31:0] data, bit [1:0] resp);
    resp_data[ticket] = data;
    resp_code[ticket] = resp;
    accesses++;
  endfunction

  // Drop queued accesses that have not started, releasing their callers
  function void flush();
    foreach (requests[i]) finish(requests[i].ticket, 32'h0, 2'b11);
    requests.delete();
  endfunction

  function bit done(int unsigned ticket);
    return resp_code.exists(ticket);
  endfunction

  // Polls in half-cycle steps; the bus process answers on clock edges
  task access(bit write, bit [31:0] addr, bit [31:0] data, bit [3:0] strb, output bit [31:0] rd,
              output bit [1:0] resp);
    int unsigned ticket;
    ticket = post(write, addr, data, strb);
    while (!resp_code.exists(ticket)) #1;
    rd = resp_data[ticket];
    resp = resp_code[ticket];
    resp_data.delete(ticket);
    resp_code.delete(ticket);
  endtask

  // Response 11b marks an access dropped by a reset
  task write(bit [31:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit [1:0] resp;
    access(1'b1, addr, data, 4'hF, unused, resp);
    if (resp != 2'b00 && resp != 2'b11)
      csh_tb_pkg::tb_error($sformatf("%s write %h = %h got response %0d", name, addr, data, resp));
  endtask

  task read(bit [31:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    access(1'b0, addr, 32'h0, 4'h0, data, resp);
    if (resp != 2'b00 && resp != 2'b11)
      csh_tb_pkg::tb_error($sformatf("%s read %h got response %0d", name, addr, resp));
  endtask

endclass

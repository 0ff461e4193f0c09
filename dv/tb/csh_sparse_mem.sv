// ============================================================================
// csh_sparse_mem.sv
// Sparse byte store in 4 KiB pages
// ============================================================================

`timescale 1ns / 1ps

class csh_sparse_mem;

  typedef bit [7:0] page_t[4096];

  page_t    pages[longint unsigned];
  bit [7:0] blank_value;

  function new(bit [7:0] blank = 8'h00);
    blank_value = blank;
  endfunction

  function bit [7:0] read_byte(longint unsigned addr);
    longint unsigned page = addr >> 12;
    if (!pages.exists(page)) return blank_value;
    return pages[page][addr[11:0]];
  endfunction

  function void write_byte(longint unsigned addr, bit [7:0] value);
    longint unsigned page = addr >> 12;
    if (!pages.exists(page)) begin
      page_t fresh;
      foreach (fresh[i]) fresh[i] = blank_value;
      pages[page] = fresh;
    end
    pages[page][addr[11:0]] = value;
  endfunction

  function bit exists(longint unsigned addr);
    return pages.exists(addr >> 12);
  endfunction

  function bit [31:0] read_dword(longint unsigned addr);
    bit [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function void write_dword(longint unsigned addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) write_byte(addr + i, value[8*i+:8]);
  endfunction

  function bit [63:0] read_qword(longint unsigned addr);
    return {read_dword(addr + 4), read_dword(addr)};
  endfunction

  function void write_qword(longint unsigned addr, bit [63:0] value);
    write_dword(addr, value[31:0]);
    write_dword(addr + 4, value[63:32]);
  endfunction

  function bit [255:0] read_beat(longint unsigned addr);
    bit [255:0] value;
    for (int i = 0; i < 32; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function void write_beat(longint unsigned addr, bit [255:0] data, bit [31:0] strb);
    for (int i = 0; i < 32; i++) if (strb[i]) write_byte(addr + i, data[8*i+:8]);
  endfunction

  function void fill(longint unsigned addr, int unsigned length, bit [7:0] value);
    for (int unsigned i = 0; i < length; i++) write_byte(addr + i, value);
  endfunction

endclass

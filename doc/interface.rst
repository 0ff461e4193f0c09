.. ============================================================================
.. interface.rst
.. Port and register specification
.. ============================================================================

=====================================
Cashel-NVMe Interface Specification
=====================================

1 Design
========

``csh_nvme`` is the command and data path of an NVMe controller for a
DRAM-less PCIe Gen4 x4 client SSD. It fetches submission queue entries from
host memory, parses Read, Write and Flush, walks their PRPs, moves data between
host memory and the on-chip buffer SRAM, and posts completion queue entries and
MSI-X messages. All other commands, admin commands included, are handed
to firmware verbatim. Firmware moves the data of such a command through the same
PRP walker and DMA engine and completes it through the same completion engine.

The block runs on one clock (``clk``, 320 MHz) with one active-low asynchronous
reset (``rst_n``). All ports are synchronous to ``clk``. The host side is seen
through a PCIe transaction layer that bridges BAR0 to an AXI4-Lite slave and
host memory to an AXI4 master. The flash back end is reached through a
descriptor interface and the buffer SRAM through a second AXI4 master. Firmware
on the management core uses an APB port.

The controller follows the NVM Express Base Specification, revision 1.4,
within these limits: memory page size 4 KiB only, PRP only (no SGL and no
metadata), physically contiguous queues only, up to four namespaces of 512 B or
4 KiB LBAs, and a maximum data transfer size of 256 KiB. The NVMe terms used
below (SQ, CQ, doorbell, phase tag, PRP list) have their meaning in that
specification.

The numbers that verification needs are collected in the following table. Each
is stated here only, and later sections refer to it by name.

.. list-table:: Sizes and bounds
   :header-rows: 1
   :widths: 30 14 56

   * - Item
     - Value
     - Meaning
   * - Queue pairs
     - 33
     - QID 0 (admin) to 32
   * - Queue entries
     - 2 to 4096
     - CAP.MQES = 0FFFh, sizes are 0-based in registers
   * - Command contexts
     - 256
     - Commands in flight across all queues
   * - Admin reserve
     - 8
     - Contexts only the admin queue may use (AER limit 4 plus 4)
   * - I/O command limit
     - 248
     - I/O commands fetched and not yet freed, at all times
   * - Staging ring
     - 32
     - Fetched entries waiting for the parser
   * - Entries per fetch
     - 8
     - Upper bound of one SQ read (512 bytes)
   * - Host read tags
     - 32
     - ARID values 0 to 31, one outstanding read per ARID
   * - Data read tags
     - 28
     - Host reads for data that may be outstanding at once
   * - Host burst
     - 512 B, 16 beats
     - Upper bound of one host read or write burst
   * - Chunk
     - 4 KiB
     - Unit of buffer slots and of back-end handoff
   * - Chunks per command
     - 64
     - 256 KiB at most
   * - Mailbox
     - 16
     - Entries waiting for firmware
   * - Firmware DMA requests
     - 16
     - Issued and not yet popped from the return FIFO
   * - Stop delay
     - 3 cycles
     - From the cycle in which the BAR0 write that starts a disable or an
       abrupt shutdown takes effect (section 2.3) to cycle r of the stop
   * - Arm delay
     - 8 cycles
     - From the APB write that arms an abort slot or starts DELETE_SQ to
       the first checkpoint handshake that must see it
   * - Mark delay
     - 8 cycles
     - From the command tracker taking a ``be_slot`` or ``be_done`` transfer
       to cycle r of a mark by an abort slot or a deletion (section 5.6)
   * - Returns held at cycle r
     - 4
     - Chunk returns without ``be_chunk_err`` that can still reach
       ``be_chunk`` after cycle r of their command (section 5.6)
   * - Descriptors behind an abort
     - 10
     - Descriptors that an abort can still hit after its ``be_abort``
       handshake (section 6.3)
   * - Abort slots
     - 4
     - Concurrent aborts by SQID and CID
   * - Sequence number
     - 16 bits
     - Fetch sequence number, wraps modulo 65536
   * - Abort expiry
     - 16384
     - Entries numbered after an armed slot before it expires
   * - CAP.TO
     - 14h
     - 10 s for a change of CSTS.RDY
   * - Aggregation tick
     - 32000 cycles
     - Reset value of AGG_TICK (100 us at 320 MHz)
   * - MSI-X vectors
     - 33
     - Vector 0 to 32

2 Ports
=======

2.1 Handshakes
--------------

Each ``_valid``/``_ready`` pair follows the AXI handshake rule of the AMBA AXI
Protocol Specification (section Basic read and write transactions). A transfer
takes place in a cycle where both are high, and once valid is high it stays high
with a stable payload until the transfer. The block never lets one of its valid
outputs depend on the ready input of the same channel. The environment may do
so. The APB port follows the AMBA APB Protocol Specification, with wait states.

While ``rst_n`` is low, all valid and ready outputs of the block are low, so no
port accepts a transfer.

2.2 Clock, reset and configuration
----------------------------------

The following signals carry clock, reset and the PCIe configuration bits that
the block needs.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 320 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Release must be synchronous to ``clk``
   * - ``msix_enable``
     - in
     - 1
     - MSI-X Enable bit of the MSI-X capability
   * - ``msix_fn_mask``
     - in
     - 1
     - Function Mask bit of the MSI-X capability
   * - ``fw_irq``
     - out
     - 1
     - Level interrupt to firmware, high while an enabled event is pending

2.3 BAR0 slave
--------------

BAR0 is a 32-bit AXI4-Lite slave with a 14-bit byte address. The signals are
listed below. Section 3 gives the register map.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - Write address handshake
   * - ``s_axil_awaddr``
     - in
     - 14
     - Write byte address, bits 1:0 ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - Write data handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Byte strobes, a write takes effect only with all four set
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - Always OKAY (00b)
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - Read address handshake
   * - ``s_axil_araddr``
     - in
     - 14
     - Read byte address, bits 1:0 ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - Read data handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - Always OKAY (00b)

The slave handles one write and one read at a time. AW and W may arrive in
either order, and the slave takes both into holding registers while the write
before them is still in progress. A write takes effect in the cycle after the
later of its AW and W handshakes and the B handshake of the write before it,
so a write handshaken in cycle t with no write ahead takes effect in cycle
t + 1, and writes take effect in the order they arrive. The B response follows
the write taking effect. A read and a write that are in progress together may
be ordered either way. Back-to-back SQ tail doorbell writes are taken at an
average of one every 6.9 cycles when they add no entries, and one every 7.4 to
7.6 cycles when each adds entries and so starts a fetch. A CQ head
doorbell write is answered only after the completion engine has checked the
value against the entries it has posted, so its B response can take longer.

2.4 Host memory master
----------------------

Host memory is reached through a 256-bit AXI4 master with 64-bit addresses and
5-bit IDs, listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 8 54

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m_axi_host_awvalid``, ``_awready``
     - out, in
     - 1
     - Write address handshake
   * - ``m_axi_host_awid``
     - out
     - 5
     - Always 0
   * - ``m_axi_host_awaddr``
     - out
     - 64
     - Byte address of the first byte written, dword aligned
   * - ``m_axi_host_awlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_host_awsize``
     - out
     - 3
     - Always 101b (32 bytes)
   * - ``m_axi_host_awburst``
     - out
     - 2
     - Always INCR (01b)
   * - ``m_axi_host_wvalid``, ``_wready``
     - out, in
     - 1
     - Write data handshake
   * - ``m_axi_host_wdata``
     - out
     - 256
     - Write data, byte lanes as for the address
   * - ``m_axi_host_wstrb``
     - out
     - 32
     - Set exactly for the bytes written
   * - ``m_axi_host_wlast``
     - out
     - 1
     - Last beat of the burst
   * - ``m_axi_host_bvalid``, ``_bready``
     - in, out
     - 1
     - Write response handshake
   * - ``m_axi_host_bid``
     - in
     - 5
     - Must be 0
   * - ``m_axi_host_bresp``
     - in
     - 2
     - SLVERR or DECERR (bit 1 set) marks the burst as failed
   * - ``m_axi_host_arvalid``, ``_arready``
     - out, in
     - 1
     - Read address handshake
   * - ``m_axi_host_arid``
     - out
     - 5
     - Read tag
   * - ``m_axi_host_araddr``
     - out
     - 64
     - Byte address of the first byte wanted, dword aligned
   * - ``m_axi_host_arlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_host_arsize``
     - out
     - 3
     - Always 101b (32 bytes)
   * - ``m_axi_host_arburst``
     - out
     - 2
     - Always INCR (01b)
   * - ``m_axi_host_rvalid``, ``_rready``
     - in, out
     - 1
     - Read data handshake
   * - ``m_axi_host_rid``
     - in
     - 5
     - Tag of the read this beat belongs to
   * - ``m_axi_host_rdata``
     - in
     - 256
     - Read data
   * - ``m_axi_host_rresp``
     - in
     - 2
     - SLVERR or DECERR on any beat marks the burst as failed
   * - ``m_axi_host_rlast``
     - in
     - 1
     - Last beat of the burst

A host burst, read or write, carries at most 512 bytes in at most 16 beats
and does not cross a 4 KiB address boundary. A burst may start at any dword
address. In the first beat the bytes below the start address are not written
(their strobes are clear) or, for a read, are ignored. The ARID of a read is a
tag that is not reused until the RLAST beat of the previous read with that tag
has been received. Reads with different tags may return in any order and may be
interleaved at beat level. All writes use ID 0, so their B responses return in
AW order. The write data of a burst may be presented before its AW, on this
master and on the buffer master.

2.5 Buffer master
-----------------

The buffer SRAM is reached through a 256-bit AXI4 master with 32-bit addresses
and no ID signals. Reads use one ID and writes another, inside the
interconnect. The signals are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 8 54

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m_axi_buf_aw*``
     - out, in
     - 
     - ``awvalid``, ``awready``, ``awaddr`` (32), ``awlen`` (8),
       ``awsize`` (3), ``awburst`` (2)
   * - ``m_axi_buf_w*``
     - out, in
     - 
     - ``wvalid``, ``wready``, ``wdata`` (256), ``wstrb`` (32), ``wlast``
   * - ``m_axi_buf_b*``
     - in, out
     - 
     - ``bvalid``, ``bready``, ``bresp`` (2)
   * - ``m_axi_buf_ar*``
     - out, in
     - 
     - ``arvalid``, ``arready``, ``araddr`` (32), ``arlen`` (8),
       ``arsize`` (3), ``arburst`` (2)
   * - ``m_axi_buf_r*``
     - in, out
     - 
     - ``rvalid``, ``rready``, ``rdata`` (256), ``rresp`` (2), ``rlast``

Buffer bursts are INCR bursts of 32-byte beats, at most 16 beats long, and do not
cross a 4 KiB boundary. Buffer writes set strobes only for bytes that carry
data. Buffer reads may fetch whole beats. A response with bit 1 set (SLVERR or
DECERR) marks the burst as failed.

2.6 Firmware APB slave
----------------------

Firmware reaches the block through a 32-bit APB slave with a 12-bit byte
address, listed below. Section 4 gives the register map.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB control
   * - ``apb_paddr``
     - in
     - 12
     - Byte address, bits 1:0 ignored
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pready``
     - out
     - 1
     - Ends the access, may be held low for wait states
   * - ``apb_prdata``
     - out
     - 32
     - Read data
   * - ``apb_pslverr``
     - out
     - 1
     - Always 0

2.7 Back-end channels
---------------------

The flash back end is connected through five valid/ready channels, listed
below. Section 6 gives their protocol.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``be_cmd_valid``, ``be_cmd_ready``
     - out, in
     - 1
     - Command descriptor handshake
   * - ``be_cmd_ctx``
     - out
     - 8
     - Context number of the command
   * - ``be_cmd_opcode``
     - out
     - 8
     - 00h Flush, 01h Write, 02h Read
   * - ``be_cmd_nsid``
     - out
     - 32
     - NSID as in the entry (FFFFFFFFh for a Flush of all namespaces)
   * - ``be_cmd_slba``
     - out
     - 64
     - Starting LBA (0 for Flush)
   * - ``be_cmd_nlb``
     - out
     - 16
     - Number of LBAs, 0-based (0 for Flush)
   * - ``be_cmd_fua``
     - out
     - 1
     - Force Unit Access
   * - ``be_cmd_chunks``
     - out
     - 7
     - Chunks of the transfer, 0 for Flush
   * - ``be_cmd_sqid``, ``be_cmd_cid``
     - out
     - 6, 16
     - Queue and command ID of the entry
   * - ``be_cmd_seq``
     - out
     - 16
     - Fetch sequence number of the entry
   * - ``be_abort_valid``, ``be_abort_ready``
     - out, in
     - 1
     - Abort request handshake
   * - ``be_abort_kind``
     - out
     - 2
     - 0 by SQID and CID, 1 by SQID, 2 all, 3 fence
   * - ``be_abort_sqid``, ``be_abort_cid``
     - out
     - 6, 16
     - Target (CID is 0 for kinds 1 to 3, SQID is 0 for kinds 2 and 3)
   * - ``be_abort_seq``
     - out
     - 16
     - Only commands numbered before this value are hit (0 for kind 3)
   * - ``be_slot_valid``, ``be_slot_ready``
     - in, out
     - 1
     - Buffer slot handshake
   * - ``be_slot_ctx``, ``be_slot_chunk``
     - in
     - 8, 6
     - Context and chunk index of the slot
   * - ``be_slot_addr``
     - in
     - 32
     - Buffer address of the slot, 4 KiB aligned
   * - ``be_slot_err``
     - in
     - 1
     - Media error, the slot holds no valid data
   * - ``be_chunk_valid``, ``be_chunk_ready``
     - out, in
     - 1
     - Chunk return handshake
   * - ``be_chunk_ctx``, ``be_chunk_chunk``, ``be_chunk_addr``
     - out
     - 8, 6, 32
     - Copies of the slot being returned
   * - ``be_chunk_err``
     - out
     - 1
     - The chunk is not good (see section 6)
   * - ``be_done_valid``, ``be_done_ready``
     - in, out
     - 1
     - Command done handshake
   * - ``be_done_ctx``
     - in
     - 8
     - Context of the finished command
   * - ``be_done_status``
     - in
     - 15
     - NVMe status field, 0 for success
   * - ``be_done_slots``
     - in
     - 7
     - Number of slots sent for the command

All statuses in this document, on ports and in registers, are the 15-bit NVMe
status field of CQ entry dword 3 bits 31:17, laid out as {DNR, M, CRD[1:0],
SCT[2:0], SC[7:0]} from bit 14 down to bit 0.

3 BAR0 Registers
================

3.1 Access rules
----------------

BAR0 accesses are 32-bit accesses. A write whose strobes are not all set
changes nothing. A write to an unmapped address or to a read-only register
changes nothing, and a read of an unmapped address returns 0. All responses are
OKAY. Reserved bits read as 0 and ignore writes.

A BAR0 read can be held behind MSI-X message writes (section 9.3). No other
rule delays a read.

3.2 Register map
----------------

The BAR0 map follows the NVM Express Base Specification (section Controller
Registers) with CAP.DSTRD = 0. The registers are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 16 46

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0000h
     - CAP
     - RO
     - 1403_0FFFh
     - Capabilities, low dword
   * - 0004h
     - CAP (high)
     - RO
     - 0000_0020h
     - Capabilities, high dword
   * - 0008h
     - VS
     - RO
     - 0001_0400h
     - Version 1.4.0
   * - 000Ch
     - INTMS
     - RW1S
     - 0
     - Interrupt mask set
   * - 0010h
     - INTMC
     - RW1C
     - 0
     - Interrupt mask clear
   * - 0014h
     - CC
     - RW
     - 0
     - Controller configuration
   * - 001Ch
     - CSTS
     - RO
     - 0
     - Controller status
   * - 0020h
     - NSSR
     - RO
     - 0
     - Subsystem reset, not supported
   * - 0024h
     - AQA
     - RW
     - 0
     - Admin queue sizes
   * - 0028h, 002Ch
     - ASQ
     - RW
     - 0
     - Admin SQ base, low and high dword
   * - 0030h, 0034h
     - ACQ
     - RW
     - 0
     - Admin CQ base, low and high dword
   * - 1000h + 8y
     - SQyTDBL
     - WO
     - 0
     - SQ y tail doorbell, y = 0 to 32
   * - 1004h + 8y
     - CQyHDBL
     - WO
     - 0
     - CQ y head doorbell, y = 0 to 32
   * - 2000h + 16v
     - MSI-X entry v
     - RW
     - see 3.8
     - MSI-X table, v = 0 to 32
   * - 3000h, 3004h
     - PBA
     - RO
     - 0
     - MSI-X pending bits

Because the interrupt mode is always MSI-X, INTMS and INTMC only hold a 32-bit
mask register (IVMS) with no effect on any interrupt. A write to INTMS sets the
written ones in IVMS, a write to INTMC clears them, and a read of either returns
IVMS. Doorbell reads return 0.

3.3 CAP
-------

The CAP fields are listed below with bit positions in the 64-bit register.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 62

   * - Field
     - Bits
     - Value
     - Meaning
   * - MQES
     - 15:0
     - 0FFFh
     - Queues of up to 4096 entries
   * - CQR
     - 16
     - 1
     - Queues must be physically contiguous
   * - AMS
     - 18:17
     - 01b
     - Weighted round robin with urgent class is supported
   * - TO
     - 31:24
     - 14h
     - Timeout in 500 ms units
   * - DSTRD
     - 35:32
     - 0
     - Doorbell stride of 4 bytes
   * - NSSRS
     - 36
     - 0
     - No subsystem reset
   * - CSS
     - 44:37
     - 01h
     - NVM command set
   * - BPS
     - 45
     - 0
     - No boot partitions
   * - MPSMIN, MPSMAX
     - 51:48, 55:52
     - 0, 0
     - 4 KiB memory pages only

3.4 CC
------

The CC fields are listed below. CSS, MPS and AMS take a written value only if
CC.EN was 0 before the write, including the write that sets EN. Otherwise they
keep their value. EN, SHN, IOSQES and IOCQES always take the written value.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Field
     - Bits
     - Meaning
   * - EN
     - 0
     - Enable (section 10.1 and 10.2)
   * - CSS
     - 6:4
     - Command set, must be 000b (NVM)
   * - MPS
     - 10:7
     - Memory page size, must be 0 (4 KiB)
   * - AMS
     - 13:11
     - Arbitration, 000b round robin or 001b weighted round robin with urgent
   * - SHN
     - 15:14
     - Shutdown notification, 01b normal, 10b or 11b abrupt
   * - IOSQES
     - 19:16
     - I/O SQ entry size, checked by firmware when an I/O SQ is created (6)
   * - IOCQES
     - 23:20
     - I/O CQ entry size, checked by firmware when an I/O CQ is created (4)

3.5 CSTS
--------

The CSTS fields are listed below. Section 10 says when each changes.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Field
     - Bits
     - Meaning
   * - RDY
     - 0
     - Ready
   * - CFS
     - 1
     - Controller fatal status
   * - SHST
     - 3:2
     - Shutdown status, 00b none, 01b occurring, 10b complete
   * - NSSRO
     - 4
     - Always 0
   * - PP
     - 5
     - Always 0

3.6 AQA, ASQ and ACQ
--------------------

AQA holds ASQS in bits 11:0 and ACQS in bits 27:16, both 0-based. ASQ and ACQ
hold 4 KiB aligned base addresses, and their bits 11:0 read as 0. The three
registers can be written at any time and are sampled only when an enable
sequence creates the admin queue pair. A size field of 0 gives a queue of one
entry, which cannot hold a command.

3.7 Doorbells
-------------

A doorbell write is checked, and only a write that passes all checks is
stored. A failing write changes nothing and is reported to firmware with the
QID, the written value and the reason of the first check that failed, in the
order of the following table. Doorbell addresses above the 33 queue pairs (from
1108h) are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Order
     - SQ tail doorbell check
     - CQ head doorbell check
   * - 1
     - The SQ is valid (reason ABSENT)
     - The CQ is valid (reason ABSENT)
   * - 2
     - CC.EN = 1, CSTS.RDY = 1 and no shutdown has been requested (reason
       NOT_READY)
     - 
   * - 3
     - The value is below the queue size (reason SIZE)
     - The value is below the queue size (reason SIZE)
   * - 4
     - 
     - With head h, new value n and tail t (the next slot the block will
       write), (n - h) mod size is at most (t - h) mod size (reason BEYOND)

A doorbell value is held in bits 15:0 of the written dword (NVM Express Base
Specification, sections Submission Queue y Tail Doorbell and Completion Queue y
Head Doorbell). Bits 31:16 are reserved. They are ignored, so they take part in no
check and change nothing, and DBERR_VALUE still captures the whole dword. Bits
15:12 belong to the value, so a value with any of them set fails with SIZE. A
write that fails any check leaves the stored value and every other state as it
was.

An SQ that is being deleted stays valid for doorbells until its deletion ends.
A tail value written during the deletion is stored but starts no fetch. Once
the deletion has ended the SQ is invalid, and a tail write fails with ABSENT.
A CQ head write takes effect when the completion engine has checked it. If the
CQ is deleted, or the controller is disabled, after the valid check and
before that point, the write fails with ABSENT and changes nothing. The reasons
map onto the error events of the Asynchronous Event Request command of that
specification, so firmware can report ABSENT as a write to an invalid doorbell
register and SIZE and BEYOND as an invalid doorbell write value.
A stored SQ tail value that leaves the fetch pointer behind makes (tail - fetch
pointer) mod size new entries available. The block does not check whether the
host overran entries it had not yet fetched. A stored CQ head value frees the
CQ slots up to it.

3.8 MSI-X table and PBA
-----------------------

The MSI-X table holds 33 entries of 16 bytes from 2000h, laid out as in the PCI
Express Base Specification (section MSI-X Table Structure). The fields are
listed below. Addresses from 2210h to 2FFFh are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 14 24 16 46

   * - Offset
     - Field
     - Reset
     - Meaning
   * - +0h
     - Message Address
     - undefined
     - Bits 31:2, bits 1:0 read as 0
   * - +4h
     - Message Upper Address
     - undefined
     - Bits 63:32
   * - +8h
     - Message Data
     - undefined
     - 32-bit data of the message
   * - +Ch
     - Vector Control
     - 1
     - Bit 0 is the mask bit, other bits read as 0

Address and data are not reset. They read as undefined values until the host
writes them. The mask bits are reset to 1, so all vectors are
masked from the first cycle after reset. The PBA holds one pending bit per
vector, vectors 0 to 31 in 3000h and vector 32 in bit 0 of 3004h. It is read
only, and reads of 3008h to 3FFFh return 0. Firmware has no access to the table
or the PBA.

4 Firmware APB Registers
========================

4.1 Access rules
----------------

APB accesses are 32 bits wide. PSLVERR is always 0. A read of an unmapped
address returns 0, and a write to one changes nothing. Reserved bits read as 0.
No read has a side effect. A bit marked "go" starts an action when written with
1 and reads as 1 while that action is busy.

Every access has one wait state, because PREADY is registered. A write takes
effect in the first cycle of its access phase, one cycle before PREADY, and the
delays in this document count from that cycle. The accesses that can be held
longer are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Held
   * - Read of MBOX_INFO, MBOX_SQE or FWDMA_RET while its FIFO is not empty
     - 3 to 5 wait states in all
   * - Write of an FWCPL register
     - Until the previous firmware completion has been taken
   * - Write of QOP_BASE, QOP_SIZE, QOP_ATTR, QOP_AGG or QOP_CTRL
     - While a started primitive waits to be taken, which ends at most 7
       cycles after the write of GO (behind a queue creation of the enable
       sequence)
   * - Write of ARM to ABT_CTRL
     - Until 8 cycles after the slot last left ARMED

4.2 Register map
----------------

The APB registers are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 20 10 12 44

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 000h
     - ID
     - RO
     - 4353_0100h
     - Block ID ("CS") and version 1.0
   * - 004h
     - HWSTAT
     - RO
     - 0
     - Controller state
   * - 008h
     - CC
     - RO
     - 0
     - Copy of BAR0 CC
   * - 010h
     - EVT_STATUS
     - RO, W1C
     - 0
     - Pending events
   * - 014h
     - EVT_ENABLE
     - RW
     - 0
     - Events that drive ``fw_irq``
   * - 018h
     - SHN_ACK
     - WO
     - 
     - Bit 0 acknowledges a shutdown
   * - 020h
     - ARB
     - RW
     - 0
     - Arbitration settings
   * - 024h
     - AGG_TICK
     - RW
     - 32000
     - Cycles per aggregation time unit, bits 15:0
   * - 030h
     - DBERR_INFO
     - RO
     - 0
     - Doorbell error capture
   * - 034h
     - DBERR_VALUE
     - RO
     - 0
     - Value of the captured doorbell write
   * - 040h
     - ERR_INFO
     - RO
     - 0
     - Transfer error capture
   * - 044h, 048h
     - ERR_ADDR
     - RO
     - 0
     - Address of the failed burst, low and high dword
   * - 060h, 064h
     - QOP_BASE
     - RW
     - 0
     - Queue base, low (bits 31:12) and high dword
   * - 068h
     - QOP_SIZE
     - RW
     - 0
     - Queue size, 0-based, bits 11:0
   * - 06Ch
     - QOP_ATTR
     - RW
     - 0
     - CQID, QPRIO, IV, IEN
   * - 070h
     - QOP_AGG
     - RW
     - 0
     - THR, TIME, CD
   * - 074h
     - QOP_CTRL
     - RW, go
     - 0
     - Operation, QID, GO
   * - 078h
     - QOP_STATUS
     - RO
     - 0
     - BUSY and RESULT
   * - 080h + 16n
     - NS_CFG
     - RW
     - 0
     - Namespace n + 1: ACTIVE, LBA4K
   * - 084h + 16n, 088h + 16n
     - NS_NSZE
     - RW
     - 0
     - Namespace n + 1 size in LBAs, low and high dword
   * - 200h
     - MBOX_COUNT
     - RO
     - 0
     - Entries in the mailbox, 0 to 16
   * - 204h
     - MBOX_INFO
     - RO
     - 0
     - CTX, SQID and SEQ of the head entry
   * - 208h
     - MBOX_POP
     - WO
     - 
     - Bit 0 removes the head entry
   * - 240h to 27Ch
     - MBOX_SQE
     - RO
     - 0
     - Dwords 0 to 15 of the head entry
   * - 300h
     - FWCPL_CTX
     - RW
     - 0
     - Context to complete
   * - 304h
     - FWCPL_STATUS
     - RW
     - 0
     - Status field, bits 14:0
   * - 308h, 30Ch
     - FWCPL_DW0, FWCPL_DW1
     - RW
     - 0
     - Dwords 0 and 1 of the CQ entry
   * - 310h
     - FWCPL_NDMA
     - RW
     - 0
     - DMA requests issued for the command, bits 6:0
   * - 314h
     - FWCPL_CTRL
     - go
     - 0
     - GO (bit 0), DROP_CTX (bits 15:8)
   * - 340h
     - FWDMA_CTX
     - RW
     - 0
     - Context of the request
   * - 344h
     - FWDMA_TOTAL
     - RW
     - 0
     - Transfer length of the command in bytes, bits 18:0
   * - 348h
     - FWDMA_CHUNK
     - RW
     - 0
     - Chunk index, bits 5:0
   * - 34Ch
     - FWDMA_BYTES
     - RW
     - 0
     - Bytes of the request, 1 to 4096, bits 12:0
   * - 350h
     - FWDMA_BUFADDR
     - RW
     - 0
     - Buffer address, bits 31:12
   * - 354h
     - FWDMA_DIR
     - RW
     - 0
     - Bit 0 is 0 for buffer to host and 1 for host to buffer
   * - 358h
     - FWDMA_CTRL
     - go
     - 0
     - GO (bit 0)
   * - 360h
     - FWDMA_RET_COUNT
     - RO
     - 0
     - Entries in the return FIFO, 0 to 16
   * - 364h
     - FWDMA_RET
     - RO
     - 0
     - CTX, CHUNK and STATUS of the head return
   * - 368h
     - FWDMA_RET_POP
     - WO
     - 
     - Bit 0 removes the head return
   * - 400h + 16s
     - ABT_ID
     - RW
     - 0
     - Abort slot s: CID (15:0), SQID (21:16)
   * - 404h + 16s
     - ABT_SEQ
     - RW
     - 0
     - Abort slot s: sequence number of the Abort command
   * - 408h + 16s
     - ABT_CTRL
     - WO
     - 
     - Abort slot s: ARM (bit 0), DISARM (bit 1)
   * - 40Ch + 16s
     - ABT_STATE
     - RO
     - 0
     - Abort slot s: state, bits 2:0

4.3 Controller state and events
-------------------------------

HWSTAT bits 2:0 give the controller state as the last controller event left it.
The codes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - State
     - Entered on
   * - 0
     - DISABLED
     - Reset, or the DISABLED event
   * - 1
     - READY
     - The ENABLED event
   * - 2
     - DISABLING
     - The DISABLING event
   * - 3
     - SHN_NORMAL
     - The SHN_NORMAL event
   * - 4
     - SHN_ABRUPT
     - The SHN_ABRUPT event
   * - 5
     - FAILED
     - The BAD_CONFIG event
   * - -
     - (unchanged)
     - The FATAL event leaves HWSTAT as it was

EVT_STATUS holds one bit per event, listed below. Bits 0 and 1 follow the level
of their FIFO and ignore writes. The other bits are set by the event and
cleared by writing 1. ``fw_irq`` is high while any bit of EVT_STATUS AND
EVT_ENABLE is set. The controller events (bits 6 to 12) take effect one per
cycle. Events raised in the same cycle take effect lowest bit first, and HWSTAT
is left as the last of them leaves it. A repeat of an event that has not yet
taken effect is merged with it.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Bit
     - Name
     - Set when
   * - 0
     - MBOX
     - The mailbox is not empty
   * - 1
     - DMA_RET
     - The firmware DMA return FIFO is not empty
   * - 2
     - QOP_DONE
     - A queue primitive has finished (BUSY fell)
   * - 3
     - DB_ERR
     - An invalid doorbell write was captured
   * - 4
     - XFER_ERR
     - A host or buffer error response was captured
   * - 5
     - FWCPL_DROP
     - A firmware completion was dropped
   * - 6
     - ENABLED
     - CSTS.RDY rose after an enable
   * - 7
     - DISABLING
     - CC.EN was cleared and the drain started
   * - 8
     - SHN_NORMAL
     - A normal shutdown started, or its acknowledge was refused or dropped
       (section 10.3)
   * - 9
     - SHN_ABRUPT
     - An abrupt shutdown started
   * - 10
     - BAD_CONFIG
     - An enable found a bad configuration
   * - 11
     - FATAL
     - CSTS.CFS was set by a host error
   * - 12
     - DISABLED
     - A disable finished and CSTS.RDY fell
   * - 13
     - ABORT
     - An abort slot reached ABORTED, COMPLETED or EXPIRED

The CC register at 008h is a read-only copy of BAR0 CC. Firmware uses it for
the IOSQES and IOCQES checks of queue creation. A write of 1 to SHN_ACK bit 0
acknowledges a shutdown (section 10.3). An acknowledge belongs to a shutdown
from the first cycle in which CSTS.SHST reads 01b, which is two cycles before
HWSTAT shows SHN_NORMAL. It is ignored while no shutdown is in progress,
including one written before that cycle, and refused during a normal shutdown
while the mailbox holds an entry or is taking one.

4.4 Arbitration and aggregation settings
----------------------------------------

ARB holds the arbitration settings in the layout of Set Features Arbitration
(NVM Express Base Specification, section Arbitration feature): AB in bits 2:0,
LPW in 15:8, MPW in 23:16 and HPW in 31:24. A new value applies from the next
arbitration decision. AGG_TICK sets the length of the aggregation time unit in
cycles. The tick counter restarts when a value different from the current one
is written. A write of the current value has no effect. A value of 0 stops the
tick, so aggregation timers never expire.

4.5 Error captures
------------------

Each capture holds the first error after its event bit was last cleared. A
later error while the bit is set only sets OVERFLOW (bit 31). Clearing the event
bit rearms the capture and clears OVERFLOW.

DBERR_INFO holds the QID in bits 5:0, bit 12 set for an SQ tail doorbell and
clear for a CQ head doorbell, and the reason in bits 17:16. The reason codes are
listed below. DBERR_VALUE holds the 32-bit value that was written.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Reason
     - Meaning
   * - 0
     - ABSENT
     - The queue is not valid, or a CQ was deleted before its head write took effect
   * - 1
     - SIZE
     - The value is not below the queue size
   * - 2
     - BEYOND
     - The CQ head lies beyond the entries posted
   * - 3
     - NOT_READY
     - SQ tail written while not ready or after a shutdown request

ERR_INFO holds the kind in bits 2:0, bit 4 set for the buffer port, the AXI
response in bits 7:6 and the context in bits 15:8. ERR_ADDR holds the start
address of the failed burst, except for BUF_WRITE, where it holds the 4 KiB
aligned slot address of the chunk. A host read raises one error however many of
its beats fail, and reports the response of the first failing beat. Each failed
host write burst raises its own error. The kinds are listed below. The context
field is valid for kinds 1, 2, 3, 6 and 7.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Kind
     - Burst
   * - 0
     - SQ_FETCH
     - Host read of SQ entries
   * - 1
     - PRP_LIST
     - Host read of PRP list entries
   * - 2
     - DATA_READ
     - Host read of data (Write command or firmware DMA into the buffer)
   * - 3
     - DATA_WRITE
     - Host write of data (Read command or firmware DMA to the host)
   * - 4
     - CQ_WRITE
     - Host write of a CQ entry
   * - 5
     - MSIX_WRITE
     - Host write of an MSI-X message
   * - 6
     - BUF_READ
     - Buffer read
   * - 7
     - BUF_WRITE
     - Buffer write

4.6 Queue primitives
--------------------

Firmware creates and deletes I/O queues and sets their aggregation through one
primitive at a time. The operand registers are sampled when GO (QOP_CTRL bit
31) is written with 1. QOP_CTRL holds the operation in bits 2:0 and the QID in
bits 13:8. QOP_ATTR holds CQID in bits 5:0, QPRIO in bits 9:8 (0 urgent, 1
high, 2 medium, 3 low), IV in bits 21:16 and IEN in bit 24. QOP_AGG holds THR
in bits 7:0, TIME in bits 15:8 and CD in bit 16. QOP_STATUS holds BUSY in bit 0
and RESULT in bits 9:8. A GO written while BUSY is set is ignored. The
operations are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 16 40 36

   * - Code
     - Operation
     - Effect
     - Refused when
   * - 0
     - CREATE_SQ
     - SQ QID gets base, size, CQID and QPRIO. Its tail, fetch pointer and
       head are 0
     - The SQ is valid, or CQ CQID is not valid
   * - 1
     - CREATE_CQ
     - CQ QID gets base, size, IV, IEN, THR, TIME and CD. Its tail and head are
       0 and its phase is 1
     - The CQ is valid
   * - 2
     - DELETE_SQ
     - Deletes SQ QID as in section 10.5. BUSY stays set until the deletion
       has ended and its abort of kind 1 has entered the abort queue
       (section 6.3)
     - The SQ is not valid
   * - 3
     - DELETE_CQ
     - CQ QID becomes invalid
     - The CQ is not valid, or a valid SQ maps to it
   * - 4
     - SET_AGG
     - CQ QID gets THR, TIME and CD
     - The CQ is not valid

The result codes are OK (0), REFUSED (1) and BAD_QID (2). Operation codes 5
to 7 return REFUSED whatever the QID, QID 0 and QIDs above 32 included. Codes 0
to 4 return BAD_QID for QID 0 or a QID above 32. A refused or BAD_QID operation changes nothing. The primitives of firmware
and those of the enable and disable sequences (section 10) run one at a time,
in the order they start. A DELETE_SQ keeps the next primitive waiting until its
deletion has ended.
The primitives check only the consistency of the queue state. Queue size, IV
range, CQID 0 and the other checks of the NVMe admin commands are left to
firmware. Firmware should start a primitive only in the READY state. One
started in another state is still carried out, and a queue created outside the
READY state stays valid until the next disable ends.

4.7 Namespace table
-------------------

Namespace NSID n + 1 (n = 0 to 3) is described at 080h + 16n. NS_CFG bit 0 is
ACTIVE and bit 4 selects 4 KiB LBAs (0 gives 512 B). NS_NSZE holds the size in
LBAs as a 64-bit value. A command is checked against the table as it stands
when the command is parsed. Firmware must change NS_NSZE and LBA4K of an entry
only while its ACTIVE bit is 0.

4.8 Mailbox
-----------

The mailbox holds up to 16 entries in dispatch order. Each holds the 64-byte SQ
entry, its context, its SQID and its fetch sequence number. MBOX_INFO holds CTX
in bits 7:0, SQID in bits 13:8 and SEQ in bits 31:16 of the head entry, and
MBOX_SQE holds its 16 dwords. Both read as 0 when the mailbox is empty. A write
of 1 to MBOX_POP bit 0 removes the head entry and is ignored when the mailbox
is empty. Once an entry is in the mailbox its context is held by firmware.

4.9 Firmware completion
-----------------------

Firmware completes a command it holds by writing FWCPL_CTX, FWCPL_STATUS,
FWCPL_DW0, FWCPL_DW1 and FWCPL_NDMA, then 1 to FWCPL_CTRL bit 0. The fields are
sampled at that write, and bit 0 reads as 1 until the completion has been
taken. FWCPL_NDMA must equal the number of DMA requests firmware issued for the
command. A completion for a context that firmware does not hold is dropped. It
then sets the FWCPL_DROP event and writes the context into FWCPL_CTRL bits
15:8.

4.10 Firmware DMA
-----------------

A firmware DMA request moves bytes [4096 x CHUNK, 4096 x CHUNK + BYTES) of the
command's data between host memory and the buffer. Transfer byte 4096 x CHUNK
+ i is placed at buffer address BUFADDR + i. The host addresses come from the
PRP1 and PRP2 fields of the command's SQ entry, interpreted for a transfer of
TOTAL bytes (section 5.5). Firmware stages outgoing data in the buffer before
it issues the request. The operand registers are sampled when FWDMA_CTRL bit 0
is written with 1. The bit reads as 1 while the request is being taken and
while 16 requests are outstanding. A GO written while it reads 1 is ignored.

BYTES must lie between 1 and 4096 and the range must end at or below TOTAL,
which must not exceed 256 KiB. These values are not checked. A request that
breaks them moves undefined bytes but still returns once. A request for a
context that firmware does not hold moves no data, returns with status
Internal Error (06h) and must not be counted in FWCPL_NDMA.

Each request returns once, in completion order, into a 16-entry FIFO.
FWDMA_RET holds CTX in bits 7:0, CHUNK in bits 13:8 and STATUS in bits 30:16 of
the head return, and reads as 0 when the FIFO is empty. A status of 0 means the
bytes were moved. Any other status means that the command has an error
recorded and that the bytes must not be relied on. The request may still have
moved all, part or none of them, because bursts that had started complete
(section 5.6). The status is Data Transfer Error (04h) for a host error
response, Internal Error (06h) for a buffer error response, PRP Offset Invalid
(13h) for a bad PRP, or the error recorded for the command. That error can be
a mark recorded as the return passes its checkpoint (07h or 08h, section
10.7). A write of 1 to FWDMA_RET_POP bit 0 removes the head return.

4.11 Abort slots
----------------

Each of the four abort slots has a state in ABT_STATE, coded as listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Code
     - State
     - Meaning
   * - 0
     - IDLE
     - Not in use
   * - 1
     - ARMED
     - Looking for its target
   * - 2
     - ABORTED
     - The slot marked its target, which had no error recorded, or a matching
       command completed with Command Abort Requested (0007h)
   * - 3
     - COMPLETED
     - A matching command completed with any other status
   * - 4
     - EXPIRED
     - 16384 entries were numbered after the slot's own number

Writing ARM moves the slot from any state other than ARMED to ARMED with the
SQID, CID and sequence number held in ABT_ID and ABT_SEQ, and sends an abort of
kind 0 to the back end unless the slot expires at once (section 6.3). ARM
written to an armed slot is ignored, as are writes to ABT_ID and ABT_SEQ while it is armed. Writing DISARM moves the
slot to IDLE from any state. Section 10.7 gives the matching rule.

5 Command Processing
====================

5.1 Submission fetch
--------------------

An SQ is a candidate for fetching when it is valid, not being deleted, and its
stored tail differs from its fetch pointer, while the controller is READY with
CSTS.CFS clear. The arbiter picks among the candidates as the NVM Express Base
Specification describes (section Command Arbitration). With CC.AMS = 000b all
SQs, the admin SQ included, are served round robin. With CC.AMS = 001b the admin
SQ is served first, then the urgent class round robin, then the high, medium and
low classes by weighted round robin with weights HPW + 1, MPW + 1 and LPW + 1.
A weight counts entries fetched, not reads, and is shared by all backlogged
SQs of its class, which take turns round robin. While the admin SQ or an
urgent SQ has entries, including entries of a read already in progress, no
SQ of a lower class is picked. The exact interleaving between SQs is free
within these rules.

One pick issues one host read of n entries at SQ base + 64 x fetch pointer, with
ARLEN = 2n - 1. n is at least 1 and at most the smallest of 8, 2^AB (no limit
for AB = 111b), the entries available, the entries left before the queue wraps,
and the context credits. An I/O SQ is not picked while 248 I/O commands are in
flight. The read does not cross a 4 KiB boundary or the end of the queue. A
later pick of the same SQ continues from the advanced fetch pointer, so each
submitted entry is read once and in SQ order.

The staging ring never limits n. A pick is made only while the free staging
slots, less those held by earlier picks whose reads have not been issued,
cover one read at the burst limit of 2^AB entries (8 for AB of 011b and
above). When the parser falls behind and the ring fills, picks wait for room,
and every pick that is made fetches. The shares of the rules above therefore
hold whether contexts, the ring or the host limit the fetch rate.

5.2 Sequence numbers
--------------------

Each fetched entry receives the next value of one controller-wide 16-bit
sequence number as it leaves the staging ring, in fetch issue order across all
SQs. The counter is 0 after reset, counts modulo 65536 and is not reset by an
enable or a disable. Entries dropped because of a fetch error receive no
number. The number is sent in ``be_cmd_seq`` and shown in MBOX_INFO.

5.3 Command checks
------------------

All entries of the admin SQ, and I/O entries whose opcode is not Read (02h),
Write (01h) or Flush (00h), go to the mailbox unchecked. Read, Write and
Flush entries are checked in the order of the following table, and the first
failing check gives the completion status. A failing entry moves no data and is
not sent to the back end. L is the transfer length, (NLB + 1) x LBA size, and
o is PRP1 bits 11:0. NSZE is the size of the addressed namespace. Fields not
named here (FUSE, MPTR, the other dwords) are not checked.

.. list-table::
   :header-rows: 1
   :widths: 6 14 46 34

   * - Order
     - Opcodes
     - Check fails when
     - Status
   * - 1
     - Read, Write
     - PSDT is not 00b
     - Invalid Field in Command (4002h)
   * - 2
     - Read, Write
     - NSID is 0, above 4, FFFFFFFFh or inactive
     - Invalid Namespace or Format (400Bh)
   * - 2
     - Flush
     - NSID is 0, or above 4 and not FFFFFFFFh, or inactive
     - Invalid Namespace or Format (400Bh)
   * - 3
     - Read, Write
     - L is above 256 KiB
     - Invalid Field in Command (4002h)
   * - 4
     - Read, Write
     - SLBA + NLB + 1 is above NSZE, or the sum overflows 64 bits
     - LBA Out of Range (4080h)
   * - 5
     - Read, Write
     - PRP1 bits 1:0 are not 0
     - PRP Offset Invalid (4013h)
   * - 6
     - Read, Write
     - o + L is above 4096 and at most 8192, and PRP2 bits 11:0 are not 0
     - PRP Offset Invalid (4013h)
   * - 7
     - Read, Write
     - o + L is above 8192, and PRP2 bits 2:0 are not 0
     - PRP Offset Invalid (4013h)

A Flush with NSID FFFFFFFFh is accepted whatever the namespace table holds.

5.4 Dispatch
------------

An entry that passes its checks holds a context until it is freed. A Read,
Write or Flush is sent on ``be_cmd`` with ``be_cmd_chunks`` = ceil(L / 4096)
(0 for Flush). Any other entry goes into the mailbox. When the mailbox is full,
the entry waits and holds up the entries parsed after it. A command that is
marked at the command checks, by an abort slot, a deletion of its SQ or a stop
(section 10.7), is sent neither to the back end nor to the mailbox, and reaches
its completion point at once. The mark is decided only when the checks take
the entry. An entry taken before the slot was armed, the deletion started or
the stop began, which still waits for room in the mailbox or in the descriptor
queue of ``csh_be``, is sent when room appears and is marked at its later
checkpoints.

5.5 PRP handling
----------------

Transfer byte b of a command (0 to L - 1) has the host address given below,
with o = PRP1 bits 11:0.

* If b < 4096 - o, the address is PRP1 + b.
* Otherwise the byte lies in host page p = 1 + (b - (4096 - o)) / 4096 at
  offset (b - (4096 - o)) mod 4096. If o + L is at most 8192, page 1 is PRP2.
  Otherwise page p is PRP list entry p - 1.

The PRP list starts at PRP2, which may have a nonzero offset (a multiple of 8).
A list page holds the entries from its start address to the end of its 4 KiB
page. When more entries are needed than remain in a list page, the last entry
of that page is not a data page but the address of the next list page, which
starts at offset 0. Chains may be of any length. A list entry or chain pointer
whose bits 11:0 are not 0 fails the command with PRP Offset Invalid (4013h),
and no host access uses it.

List entries are fetched by reads of one or two beats (32 or 64 bytes), each
32-byte aligned. A list read never crosses the 4 KiB boundary of its list page.
It may cover up to three entries before the first one it needs and entries
beyond the last one the command needs. A list read is issued only on behalf of
a chunk that needs one of its entries. The list reads of a command may be
issued in any order, and the same entry may be read more than once. A host
error response on a list read fails the command with Data Transfer Error
(0004h). This status also applies when the same chunk finds a list entry with a
nonzero offset.

5.6 Data movement
-----------------

Chunk k of a command covers transfer bytes [4096k, min(4096(k + 1), L)). Each
chunk is moved between its buffer slot (byte i of the chunk at slot address +
i) and host memory, split into bursts that follow section 2.4 and do not span
two chunks or two host pages.

For a Read, the block reads the chunk from its slot in the buffer and writes it
to the host. For a Write, it reads the chunk from the host and writes it into
the slot. Any dword alignment of PRP1 is handled. The chunks of a command, and
the bursts of different chunks, may be moved in any order and may overlap in
time.

Once a command has an error recorded (check, data transfer, buffer, slot or
abort), its remaining chunks move no data and are returned with
``be_chunk_err`` set. The first error recorded is the one reported.

A burst is one request of at most 512 bytes. A Write chunk moves in bursts
that each read from the host and write the landed data into the slot. A Read
chunk is read from its slot in buffer bursts, which start at each segment
start and at each 512-byte boundary of the slot, and is written to the host in
host bursts, which start at each segment start and at each 512-byte boundary
of host memory. The two sets of bounds agree only when PRP1 bits 8:0 are 0,
and otherwise a host burst holds bytes of two buffer bursts. A PRP list read
is a burst of its own.

An error or abort is recorded for a command in cycle r, in which the command
tracker writes it into the context. From cycle r + 8 on, no burst of that
command starts, so the AR of a new burst (host AR of a Write burst or of a
list read, buffer AR of a Read chunk) is never first asserted at r + 8 or
later. A Write burst whose host AR was first asserted before r + 8 completes
normally, including its buffer write. A buffer burst of a Read chunk counts
as started when its AR is first asserted. A host burst of a Read chunk is
issued, with its AW and W, if the buffer burst that holds its first byte was
started, and it is not issued otherwise. Its bytes that lie in a buffer burst
that was not started go out with their strobes clear. A chunk that
finds the error recorded starts no further burst, so the host bursts of a
Read chunk that are not issued are the last ones of the chunk. Such a chunk
is returned with ``be_chunk_err`` set, so the command still completes once,
after its last chunk is back.

Cycle r lies before the first cycle in which ``be_chunk_valid`` is asserted
with ``be_chunk_err`` for any chunk of the command, so no burst of a command
starts 8 or more cycles after that cycle. A chunk whose own burst fails is
returned with ``be_chunk_err`` after its other bursts have ended. A chunk
return formed before r keeps the ``be_chunk_err`` it was formed with while it
waits to be taken, so as many as the returns held at cycle r (section 1) can
reach ``be_chunk`` after r without it. Each of them has moved its chunk
completely.

An abort slot or a deletion marks a command only at a checkpoint (section
10.7), so its cycle r is bounded by the checkpoints that the command passes at
the ports. For a Read or Write these are its ``be_slot`` and ``be_done``
transfers. ``csh_be`` takes each into a register at its handshake, and the
checkpoint is the command tracker taking it from there. A transfer waits in
that register while the tracker has no room for it, which lasts as long as
the chunk pipeline or the completion path is full. A transfer whose handshake
comes at least the arm delay (section 1) after the APB write that armed a
matching slot, or after the write of GO that started DELETE_SQ of the
command's SQ, must mark the command when the tracker takes it in cycle t,
unless the command reaches its completion point there, and r then lies at
most the mark delay after t. An earlier handshake may mark the command or
not. The arm
delay covers the APB register in ``csh_fw`` and, for a deletion, the primitive
that ``csh_qctx`` takes before it sets the deleting bit that the tracker reads.
The mark delay covers the register of the back-end port in ``csh_be`` and the
tracker stages that read the context row and write it in S2, with room for the
tracker to finish the operations ahead of the checkpoint. Chunk returns are
checkpoints as well, inside the block, and can mark the command before any of
these handshakes. After dispatch, a firmware command passes checkpoints only
when the block takes its DMA requests, their returns and its firmware
completion, none of them a port handshake, so only a stop bounds its r. A
command that passes no checkpoint after the write, chunk returns included, is
not marked, and its chunks move normally until a checkpoint marks it. For a
disable or an abrupt shutdown, r is the stop delay after the cycle in which
the BAR0 write takes effect (sections 2.3, 10.2 and 10.4), whatever
checkpoints follow.

Within one chunk, an error already recorded for the command outranks an error
of the chunk itself. For a Write chunk a host error response (0004h) outranks a
buffer error response (0006h). For a Read chunk the buffer error outranks the
host error. When a buffer read of a Read chunk fails, the strobes are clear in
every host write beat of the chunk from the first one that holds data of the
failed buffer beat. With no error recorded for the command, every host burst
of the chunk is still issued. If an error is also recorded for the command,
the host bursts are issued by the rule above, so those whose first byte lies
in a buffer burst that was not started are not issued.

5.7 Completion
--------------

A command reaches its completion point when its ``be_done`` (or, for a firmware
command, its firmware completion) has been received and all slots counted in
``be_done_slots`` (all requests counted in FWCPL_NDMA) has been received and
returned. A command that failed its checks reaches it at once. The command then
waits for a slot in its CQ. A CQ entry is written only when (tail + 1) mod size
differs from the stored head, so a CQ of N entries holds at most N - 1 unconsumed
entries. A completion that finds its CQ full waits for a head doorbell of that
CQ. Every valid head doorbell of the CQ makes it check again, also one that
frees no slot. A full CQ does not delay entries for other CQs.

Each CQ entry is written as one single-beat burst of 16 bytes at CQ base + 16 x
tail. The tail then advances, and the phase inverts each time the tail wraps to
0. Entries that request no message can be written one every 2 cycles across
all CQs and one every 3 cycles to a single CQ. When each entry requests a
message (IEN 1 and CD 1, vector unmasked), an entry goes out with its message
once every 8 cycles, for one CQ and for several alike, because each message is
looked up at the head of the shared write queue before the entries behind
it. The entry contents are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Field
     - Bits of the entry
     - Value
   * - DW0
     - 31:0
     - FWCPL_DW0 for a firmware command, otherwise 0
   * - DW1
     - 63:32
     - FWCPL_DW1 for a firmware command, otherwise 0
   * - SQHD
     - 79:64
     - SQ head of the command's SQ when the entry is formed
   * - SQID
     - 95:80
     - SQ of the command
   * - CID
     - 111:96
     - CID of the command
   * - P
     - 112
     - Current phase of the CQ
   * - Status
     - 127:113
     - First error recorded, else ``be_done_status`` or FWCPL_STATUS

The SQ head advances past an entry when that entry leaves the staging ring. It
therefore lies past the command's own entry and at or before the stored tail.
In the order CQ entries of one SQ are written, SQHD does not move backwards.
The context is freed when the CQ entry write is taken into the host write
queue, not when the host consumes the entry.

6 Back-End Protocol
===================

6.1 Normal operation
--------------------

The back end receives one descriptor per Read, Write or Flush on ``be_cmd``. For
each chunk k of a Read or Write it hands over one buffer slot on ``be_slot``
with ``be_slot_chunk`` = k. A Read slot holds the chunk's data and a Write slot
is empty. Slots of different chunks and commands may come in any order. The
block moves the chunk and then returns the slot on ``be_chunk``. For a Write the
return means the data is in the buffer, with all buffer B responses received.
For a Read it means the slot is released, with all host B responses received.
When the back end has finished a command, it sends ``be_done`` with the status
and the number of slots it sent. A Flush gets no slots and completes on its
``be_done``.

``be_chunk_err`` is set when the chunk did not move correctly. For a Write this
means the buffer slot does not hold good data. It is set when the command
already had an error or was aborted, or when any host or buffer transfer of the
chunk failed, also when the failure came after the chunk was first counted. A
slot with ``be_slot_err`` set moves no data. It records Unrecovered Read Error
(0281h) unless the command already has an error, and is returned with
``be_chunk_err`` set.

The block accepts ``be_done`` within 48 cycles while its completion engine
takes new completions and the back end takes ``be_chunk``. A completion waits
while an earlier completion of the same SQ is being placed in the CQ, and while
a chunk return queued before it has not been taken, so ``be_done`` can then
wait longer. The block may hold ``be_slot`` while its chunk pipeline is full.

6.2 Obligations of the back end
-------------------------------

The back end must keep the rules listed below. The testbench back-end model
keeps them and the bound checkers flag a breach.

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - No.
     - Rule
   * - B1
     - Accept ``be_chunk`` without waiting for any of its own ``be_slot``
       transfers to be taken.
   * - B2
     - Never write a chunk returned with ``be_chunk_err`` set to flash.
   * - B3
     - Send at most one slot for each chunk index below ``be_cmd_chunks``, and
       only for a descriptor it has received.
   * - B4
     - Leave a slot's 4 KiB of buffer untouched from the slot handoff until the
       chunk is returned.
   * - B5
     - Raise ``be_done_valid`` for a command only when each of its slots has
       been taken or is being presented on ``be_slot``. Send no slot for the
       context after that ``be_done`` until a new descriptor names the context.
   * - B6
     - Set ``be_done_slots`` to the number of slots sent for the command.
   * - B7
     - Send ``be_done`` for each descriptor, aborted or not.
   * - B8
     - Apply each abort by the rule of section 10.7, to descriptors that arrive
       after the abort as well, but only within the limits of section 6.3,
       which end it at the latest at the next fence (kind 3). A command it
       hits should end soon, with any status other than 0000h unless it sent
       a slot for every chunk. It may still send slots for it.
   * - B9
     - Be reset together with ``rst_n`` and keep no transfer from before the
       reset (section 11).
   * - B10
     - End a command with status 0000h only after sending a slot for every
       chunk, so ``be_done_slots`` equals ``be_cmd_chunks``.
   * - B11
     - Accept ``be_abort`` without waiting for any of its own ``be_slot`` or
       ``be_done`` transfers to be taken, or for a descriptor on ``be_cmd``.

A slot presented before ``be_done`` may be taken after it. The command then
completes only when that slot has been returned. Descriptors and aborts travel
on separate channels, and their order at the back end is free.

6.3 Aborts
----------

The block sends an abort of kind 0 when firmware arms an abort slot, of kind 1
when DELETE_SQ sets the deleting state of an SQ, and of kind 2 in cycle r of a
disable or an abrupt shutdown. An abort of kind 3, a fence, hits no command and
ends the aborts sent before it. Aborts wait for ``be_abort`` in an abort queue
of five places, four ahead of the port and one register that feeds them. No
APB write waits for room in it. A new request is held as one of kind 2, one of
kind 1, one for each abort slot and one fence, and enters the queue from there
at the earliest in the next cycle. Held requests enter in the order kind 2,
kind 1, fence, and then slots from the lowest, so a requested fence waits
only for requests of kinds 2 and 1. A kind 2 request that finds another still held replaces it, because its
``be_abort_seq`` is the later one and covers every command that the older one
would hit. Two kind 1 requests never meet, because DELETE_SQ stays BUSY until
its request has entered the queue. The request of a slot is dropped if the
slot leaves ARMED before the request has entered the queue. It enters only
while the slot's number is at most 16384 behind the next number, so a slot
that expires at once sends no abort.

Entries are dispatched in the order of their sequence numbers, so ``be_cmd``
carries descriptors in increasing order of ``be_cmd_seq``. Numbers are skipped
by entries that go to the mailbox and by entries that fail or are marked at
the command checks. Every descriptor that an abort can hit is numbered before
its ``be_abort_seq``. At the ``be_abort`` handshake those not yet sent wait in
the descriptor queue of ``csh_be`` or at dispatch, so at most the descriptors
behind an abort (section 1) are still to come. They all arrive ahead of any
descriptor numbered at or after ``be_abort_seq``, that is with
(``be_cmd_seq`` - ``be_abort_seq``) mod 65536 below 32768. The back end stops
applying an abort to new descriptors once such a descriptor has arrived after
the abort, once that many descriptors of any number have arrived after the
abort, or once a fence has arrived after the abort, whichever comes first. An
abort received before a fence is not applied to a descriptor whose ``be_cmd``
handshake is in a later cycle than the ``be_abort`` handshake of the fence. A
descriptor taken in the same cycle as the fence, and every command received
earlier, is still subject to it. An abort kept longer would
hit new commands, because the numbers wrap and a descriptor numbered 32768 or
more after ``be_abort_seq`` meets the rule of section 10.7 again.

The block requests fences by windows of sequence numbers. A window opens in
the first cycle in which a request of kind 0, 1 or 2 is held and no window is
open, and the next sequence number in that cycle becomes its reference. Once
the next number is 8192 or more past the reference, a fence is requested. The
window closes when the fence enters the queue, and a request still held then,
or made later, opens a new window. From the fence request until the fence's
``be_abort`` handshake, ``csh_be`` raises ``be_cmd_valid`` for no new
descriptor. A descriptor already presented stays presented (section 2.1) and
may be taken before the fence. At the ports this means that no
``be_cmd_valid`` rises while a fence is presented on ``be_abort``. Where
fences fall is otherwise free.

No command numbered after an abort is hit. A kind 1 or 2 takes its number at
most one cycle before its window opens, or after the reference when the
window is already open, and enters the queue ahead of the window's fence. A
kind 0 enters only within 16384 of the next number, which is at or after the
reference of its window, and a slot request that is still held when the fence
enters belongs to the next window. Every abort of a window is therefore
numbered at most 16384 behind the reference and is ended by the window's
fence. Every descriptor taken before that fence was numbered before the fence
request, at most 8192 after the reference. A descriptor numbered 32768 or
more after an abort therefore never meets it.

7 Firmware Protocol
===================

Firmware serves the commands that reach the mailbox. For each it pops the
entry, moves any data with DMA requests, and writes a firmware completion.
The rules follow from section 4.

* Firmware must complete each command it holds. This includes commands of an
  SQ being deleted and, during a disable or an abrupt shutdown, long-held
  commands such as Asynchronous Event Requests. Those completions are freed
  without a CQ entry.
* The status written to the CQ entry is the first error recorded for the
  command, if any, and FWCPL_STATUS otherwise. FWCPL_DW0 and FWCPL_DW1 are
  always used.
* Firmware creates and deletes I/O queues, programs the namespace table,
  arbitration and aggregation, and serves Abort with the abort slots. To abort
  a command it arms a slot with the SQID and CID from the Abort command and the
  sequence number of the Abort command itself (MBOX_INFO.SEQ).
* Firmware acknowledges a shutdown through SHN_ACK once it has finished its own
  work for the shutdown. During a normal shutdown that includes popping every
  mailbox entry, and having each firmware completion it wrote taken
  (FWCPL_CTRL bit 0 reads 0) and each DMA request it wrote returned
  (FWDMA_RET), because the block does not count those as held by the
  hardware path. On SHN_NORMAL firmware acknowledges again.

8 Ordering Rules
================

The ordering rules are listed in the following table with what the reference
model can observe at the ports.

.. list-table::
   :header-rows: 1
   :widths: 5 45 50

   * - No.
     - Rule
     - Observable check
   * - O1
     - The data writes of a command, its CQ entry and its MSI-X message go out
       on AXI write ID 0 in that order.
     - The AW of the CQ entry follows the AW of each data write of the
       command. The AW of the message follows the AW of the CQ entries it
       signals.
   * - O2
     - No CQ entry before the last data beat of its command.
     - The AW of the CQ entry comes after the B response of each data write
       of the command.
   * - O3
     - Write data is in the buffer before the back end is told.
     - ``be_chunk`` of a Write chunk comes after the B responses of all
       buffer writes to that slot for the chunk.
   * - O4
     - A Read slot is released only after the data reached the host.
     - ``be_chunk`` of a Read chunk comes after the host B responses of all
       writes of the chunk.
   * - O5
     - A command completes after the back end is done with it.
     - The CQ entry AW comes after the command's ``be_done`` and after the
       ``be_chunk`` of each slot counted in it.
   * - O6
     - A context is reused only after all its traffic has ended.
     - A ``be_cmd`` that reuses a context number comes after the ``be_done``
       of the previous command with that number and after the ``be_chunk`` of
       each of its slots.
   * - O7
     - Entries of one SQ are read in SQ order, each once.
     - SQ reads of one SQ cover consecutive slots without gap or repeat.
   * - O8
     - A CQ entry does not overwrite an unconsumed entry.
     - Checked with the full rule of section 5.7 against the head doorbells.
   * - O9
     - Host read bursts and host write bursts carry at most 512 bytes and do not
       cross 4 KiB.
     - Checked on each AR and AW.
   * - O10
     - At most 32 host reads are outstanding, one per ARID, and at most 28 of
       them for data.
     - Counted on AR and RLAST.

Across different commands the order of data writes, CQ entries and messages is
free.

9 Interrupts
============

9.1 Aggregation
---------------

Each CQ has an interrupt vector (IV) and an enable (IEN). A CQ with IEN clear
never requests a message. The admin CQ is not aggregated (section 10.1), so
each of its entries requests its own message. An I/O CQ keeps a count c of
entries written and not yet signalled, and a timer. The settings THR, TIME and
CD come from QOP_AGG at creation or from SET_AGG.

When an entry of the CQ is queued for writing, c is incremented. A message is
requested and c is cleared when CD is 1, when c is above THR (THR is 0-based,
so THR + 1 entries), or when TIME is 0. When c becomes 1 the timer restarts. It
counts the aggregation ticks (one every AGG_TICK cycles). Once it has reached
TIME while c is above 0, a message is requested and c is cleared within 33
cycles, the period of the deadline check. A timed message is therefore
requested between (TIME - 1) x AGG_TICK and TIME x AGG_TICK + 33 cycles after
the first unsignalled entry. An entry queued after the timer has reached TIME
but before the message is requested is counted as usual, and is signalled by
the timed message or by a threshold message if c passes THR first. A requested
message is queued behind the CQ entries it signals.

A timed message that has been requested but not yet queued also signals the
entries of its CQ written in the meantime. Those entries request no message of
their own, and the message is queued after the last of them.

After SET_AGG the new THR and CD apply from the next entry of the CQ, and the new
TIME from the next entry that restarts the timer. CREATE_CQ and DELETE_CQ clear
the count and timer of their CQ. The end of a disable clears them for every CQ,
so entries not yet signalled then get no message.

9.2 Masking and pending bits
----------------------------

When a queued message reaches the head of the host write queue, the block looks
up its vector at that moment. The outcome is listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition at the lookup
     - Outcome
   * - ``msix_enable`` is 0
     - Nothing is written and nothing is made pending
   * - The vector is 33 or above (an IV that firmware did not check)
     - Nothing is written and nothing is made pending
   * - The vector mask bit or ``msix_fn_mask`` is 1
     - The PBA bit of the vector is set and nothing is written
   * - Otherwise
     - A 4-byte write of Message Data to Message Address, with the table
       values current at the lookup, and the PBA bit is cleared

When the vector mask bit is cleared by a BAR0 write, or ``msix_fn_mask`` falls,
while the PBA bit of a vector is set, one message for that vector is queued. It
is looked up like any other message. If the vector is masked again by then, the
bit stays set and nothing is written. If another message of the vector has
cleared the PBA bit before this one is queued, it is dropped. A message write is
one single-beat burst with four strobes set at the address.

9.3 Held BAR0 reads
-------------------

A BAR0 read is answered only after each message write whose lookup took place
before the read was accepted has received its B response. A lookup that writes
nothing holds no read. A host that masks a vector and then reads any BAR0
register therefore knows that no message with the old address or data is still
on its way. It may then change the entry safely. Any lookup after the mask write
took effect finds the vector masked.

10 Mode Changes
===============

10.1 Enable
-----------

The controller follows CC.EN as a level. When CC.EN is 1 and the controller is
DISABLED, the enable sequence starts. It waits until the block has finished its
own initialisation after reset, then checks CC.MPS = 0, CC.CSS = 000b and CC.AMS
= 000b or 001b. With a good configuration it creates the admin queue pair from
AQA, ASQ and ACQ (SQ 0 maps to CQ 0 with vector 0, IEN 1, CD 1 and TIME 0),
clears CSTS.SHST, sets CSTS.RDY and raises ENABLED. With a bad configuration it
sets CSTS.CFS, leaves RDY at 0, raises BAD_CONFIG and waits for CC.EN to be
cleared. CSTS.RDY rises within CAP.TO of the write that set CC.EN.

10.2 Disable
------------

When CC.EN is cleared while the controller is not DISABLED, the disable
sequence starts. Fetching stops, an abort of kind 2 goes to the back end,
DISABLING is raised, and all commands in flight are marked aborted. The marking
takes effect for every command in one cycle, the cycle after the sequence
starts, and that cycle is the cycle r of section 5.6 for each of them. While
the controller is READY, shutting down or failed, r is the stop delay
(section 1) after the cycle in which the BAR0 write that clears CC.EN takes
effect (section 2.3).

From r until the disable ends, every command is marked at each checkpoint it
passes, also at the one where it reaches its completion point. An entry that
the command checks take in that time is marked there. It is passed neither to
the back end nor to the mailbox, and it is freed without a CQ entry. Every
command that reaches the back end during the disable was taken by the command
checks before r, so its sequence number lies below ``be_abort_seq`` of the
abort of kind 2. Such an entry can still be waiting for room at dispatch in
cycle r (section 5.4). It is then sent after r, to the back end or to the
mailbox, and is marked at its next checkpoint. A slot taken at r or later
moves no data.

Every chunk return formed from r on carries ``be_chunk_err``, including the
last chunk of a command. Returns formed before r follow section 5.6.

Each command runs to its completion point and is freed without a CQ entry or
message. CQ entries and messages already queued are still written. Firmware
must complete the commands it holds. A DMA request of such a command that
returns from r on reports Command Aborted due to SQ Deletion (0008h), unless an
error was recorded earlier. The disable ends when no SQ read is queued or
outstanding, the staging ring holds no fetched entry, all contexts are free
and no host or buffer transfer is outstanding. A fetched entry takes its
context in the cycle in which the command checks take it from the staging
ring, so an entry is counted in every cycle between the landing of its SQ read
and its completion. All queues then become invalid, CSTS.RDY and CSTS.CFS are
cleared, CSTS.SHST is cleared unless a shutdown was reported (section 10.4),
and DISABLED is raised. After a read of CSTS returns RDY = 0, the block issues
no host access until it is enabled again. This idle condition, and those of
the shutdowns below, must hold for 4 consecutive cycles before they take
effect.

A disable that has started always finishes. If CC.EN is set again before
then, the enable sequence starts after the disable has ended.

CC.EN cleared during the enable sequence is acted on when the step in progress
ends. That is at once while the sequence waits for the block's initialisation,
and otherwise when the creation of the admin CQ or SQ has finished. A bad
configuration found by the check is still reported first (section 10.1). The
disable sequence then runs in full, CSTS.RDY stays 0 and ENABLED is not raised.
If CC.EN is 1 again when the step ends, the enable goes on. A single CC write
that clears EN and sets SHN while the controller is READY starts only the
disable sequence. No shutdown starts, SHN_NORMAL and SHN_ABRUPT are not raised,
and CSTS.SHST stays 00b.

10.3 Normal shutdown
--------------------

A shutdown starts when the controller is READY and CC.SHN is not 00b. For SHN =
01b CSTS.SHST becomes 01b, fetching stops, SHN_NORMAL is raised, and the
commands in flight complete with CQ entries and messages. The host must keep
consuming its CQs. When no SQ read is queued or outstanding, the staging ring
holds no fetched entry, no context is held by the hardware path, no host or
buffer transfer is outstanding, and firmware has written SHN_ACK, CSTS.SHST
becomes 10b. An acknowledge written earlier is remembered. CSTS.RDY stays 1.
The context of a firmware-bound entry is held by the hardware path from the
cycle the command checks take the entry until the entry is in the mailbox,
including the time it waits for room, and again from its firmware completion
until it is freed.

An acknowledge tells the block that firmware has served every entry it was
given, so it must not count for an entry that firmware cannot have seen. A
write to SHN_ACK while the mailbox holds an entry, or is taking one, is
refused. An entry that the mailbox takes after an acknowledge was accepted
drops the acknowledge. Each of these raises SHN_NORMAL again, and CSTS.SHST
becomes 10b only after a later acknowledge.

10.4 Abrupt shutdown
--------------------

For SHN = 10b or 11b CSTS.SHST becomes 01b, SHN_ABRUPT is raised, and the
commands in flight are aborted and drained as for a disable, without CQ
entries. Cycle r is the stop delay after the cycle in which the BAR0 write
that sets CC.SHN takes effect, and the rules of section 10.2 from r on apply
until the drain has ended. CSTS.RDY stays 1 while CC.EN is 1, and the queues
stay valid. CSTS.SHST becomes 10b once the drain has ended and firmware has
written SHN_ACK.

After either shutdown has started, a further change of CC.SHN has no effect,
and fetching stays stopped until CC.EN is cleared and set again. CQ head
doorbells are still accepted. If CC.EN is cleared during a shutdown, the disable
sequence runs, and CSTS.SHST keeps reporting the shutdown. It reads 01b until
the drain has ended and SHN_ACK was written, then 10b. For a normal shutdown
that had drained without an acknowledge, the drain is then that of the
disable. It is cleared by the next enable.

10.5 SQ deletion
----------------

DELETE_SQ sets the SQ's deleting state in the third cycle after the write of
GO, or at most the ninth when the primitive waits behind a queue creation of
the enable sequence (section 4.6). In that cycle ``be_abort_seq`` of its abort
of kind 1 is taken. From that cycle no read of the SQ enters the host read
queue, and a read already queued is still issued. Each command of the SQ is
marked aborted at the next checkpoint it passes (section 10.7). An entry of the
SQ that the command checks took earlier, and that still waits at dispatch, is
sent to the back end or the mailbox (section 5.4). It was numbered before
``be_abort_seq``, so the abort of kind 1 covers it at the back end. From the
same cycle no command of the SQ claims a CQ slot. Such commands are freed
without a CQ entry or message. The deletion therefore does not wait for CQ
space, and it ends even when the host consumes nothing from the CQ until the
Delete I/O Submission Queue completion has arrived. A CQ entry that had claimed
its slot when the deleting state was set is still written. It reaches host
memory ahead of that completion, because both use write ID 0. Firmware must pop
and complete the commands of the SQ that it holds. The deletion ends and the SQ
becomes invalid when no fetch of the SQ is in progress and no fetched entry of
the SQ is still in flight. QOP_DONE is raised once the abort of kind 1 has also
entered the abort queue (section 6.3).

At the ports, each command of the SQ either gets one CQ entry (with any status)
or none. After QOP_DONE no SQ read or data transfer of the SQ takes place. A
context is freed when its CQ entry write enters the host write queue, so a CQ
entry of the SQ, and a message of its CQ, can still be written after QOP_DONE.
Both stay ahead of any later write of the block, such as the Delete I/O
Submission Queue completion. The SQHD field of an entry that the host reaps
after the Delete I/O Submission Queue completion refers to the deleted SQ and
has no meaning for an SQ created later with the same QID.

10.6 CQ deletion
----------------

DELETE_CQ is refused while a valid SQ, including one being deleted, maps to the
CQ. Otherwise the CQ becomes invalid at once, and later head doorbells for it
fail with ABSENT. So does a head doorbell that passed its valid check and had
not taken effect when the CQ became invalid (section 3.7).

10.7 Aborts and sequence numbers
--------------------------------

An armed slot with SQID q, CID i and sequence number s matches a command with
SQID q, CID i and sequence number c when (s - c) mod 65536 lies in 1 to 32767.
Only a command fetched before the Abort command can match, so a later command
that reuses the CID is never hit. The back end applies the same rule to
``be_abort``, within the limits of section 6.3, and a fence (kind 3) matches
no command. For kinds 1 and 2, ``be_abort_seq`` is the next number to be
assigned, so all commands already numbered are older and no later one is hit. For kind 1 it is taken in the
cycle the SQ's deleting state is set (section 10.5), and for kind 2 in cycle r
of the stop.

The checkpoints of a command are the command checks, where allocation and
dispatch are decided together, the arrival of each slot on ``be_slot``, each
chunk return, the ``be_done`` of the back end and, for a firmware command, the
taking of each firmware DMA request and of its firmware completion. A matching
command is marked aborted at any checkpoint it passes before its completion
point. The checkpoint at which it reaches its completion point marks nothing,
because no data is left to move, except during a stop. A disable or an abrupt
shutdown marks every command at once, and at every checkpoint until it ends
(section 10.2). A marked command moves no more data. A command marked by a slot
completes with Command Abort Requested (0007h), or with an error recorded
earlier. A command marked by a deletion or a stop, and by no slot, records
Command Aborted due to SQ Deletion (0008h) unless an error was recorded
earlier. It gets no CQ entry, and firmware sees that status in FWDMA_RET. A
command whose checks failed completes with its own status.

A slot that marks its target moves to ABORTED at that checkpoint, or to
COMPLETED when an error was recorded for the target earlier, because that error
becomes the CQ entry status. Every slot that matches the command at that
checkpoint moves there. A slot that matches an unmarked command, or a command
that another slot marked before this slot was armed, moves at the completion
point of that command, from the status of its CQ entry. It moves
to ABORTED when the status code is Command Abort Requested (SCT 0, SC 07h,
whatever DNR and M), as for a command that the back end ended after its own
abort, and to COMPLETED for any other status. The slot state and the CQ entry
status therefore agree, except after an expiry or a DISARM (below). A command
that is freed without a CQ entry after its completion point, because its SQ is
being deleted or the controller stops, leaves the slot in the state its
completion point gave.

A slot stays ARMED if its target is already past its completion point when
the slot is armed, if the target was marked by a deletion or a stop, or if
there is no target. It moves to EXPIRED when (next number - s) mod 65536
exceeds 16384, whether or not its target is still in flight, and a target
that completes later is not reported. Because the age is taken modulo 65536,
a slot armed with a number more than 16384 behind the next number expires in
the cycle after it becomes ARMED. Firmware may disarm it earlier at its own
choice. A checkpoint handshake before the DISARM write can still mark the
target, which then completes with 0007h while the slot reads IDLE.

11 Reset
========

The block has one reset, ``rst_n``, and one clock domain. Asserting ``rst_n``
returns the registers to their reset values, invalidates all queues, frees all
contexts, empties the mailbox and the return FIFO, sets the abort slots to IDLE,
clears all events, sets all MSI-X mask bits, clears the PBA and sets the
sequence number to 0. The MSI-X table address and data and the contents of the
RAMs are not reset, and nothing depends on them. While ``rst_n`` is low no port
accepts a transfer (section 2.1).

The BAR0 readies and the readies of the back-end interface are driven from
flops and rise in the second cycle after ``rst_n`` is released.
``m_axi_host_rready`` and ``m_axi_buf_bready`` are also low in the first
cycle. A BAR0 access
presented in the first cycle is therefore accepted one cycle later, and an APB
access presented in the first cycle is accepted then. Both are answered with
the reset values, with the usual wait states. The block finishes its own
initialisation about 261 cycles (one per context plus 5) after ``rst_n`` is
released. CSTS.RDY cannot rise before then, and the time is included in the
CAP.TO bound. A CC.EN written to 1 earlier is acted on when it has finished.

The host bridge, the buffer interconnect and the back end must be reset
together with ``rst_n`` and must keep no transfer from before it. Resetting the
block alone while traffic is in flight is not supported. Read data, write
responses and slots from before the reset would then meet reused tags and
contexts, and host memory can be corrupted. The bound port checkers flag a read
beat, write response or back-end transfer that has no outstanding request.

12 Errors
=========

The outcome of each error case is listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - Read, Write or Flush fails a check
     - Completes with the status of section 5.3, no data moved
   * - Host error response on a data read, data write or PRP list read
     - Data Transfer Error (0004h), XFER_ERR capture, remaining chunks move no
       data
   * - Buffer error response
     - Internal Error (0006h), XFER_ERR capture, remaining chunks move no data
   * - PRP list entry with nonzero offset
     - PRP Offset Invalid (4013h), remaining chunks move no data
   * - ``be_slot_err``
     - Unrecovered Read Error (0281h) unless an error is already recorded
   * - ``be_done_status`` not 0
     - That status, unless an error is already recorded
   * - ``be_done_status`` 0 with ``be_done_slots`` not equal to
       ``be_cmd_chunks`` (breach of rule B10)
     - Internal Error (0006h), unless an error is already recorded
   * - Host error response on an SQ fetch
     - The entries of that read are dropped, CSTS.CFS is set, fetching stops,
       XFER_ERR capture, FATAL event. SQ heads reported afterwards for that SQ
       are undefined until the controller is disabled
   * - Host error response on a CQ entry write
     - CSTS.CFS is set, fetching stops, XFER_ERR capture, FATAL event
   * - Host error response on an MSI-X write
     - XFER_ERR capture only
   * - Invalid doorbell write
     - Ignored, DB_ERR capture with QID, value and reason
   * - Firmware completion for a context it does not hold
     - Dropped, FWCPL_DROP event
   * - Firmware DMA request for a context it does not hold
     - No data moved, returned with Internal Error (0006h)
   * - Bad configuration at enable
     - CSTS.CFS set, RDY stays 0, BAD_CONFIG event
   * - BAR0 write with partial strobes, or to an unmapped or read-only address
     - Ignored, OKAY response

13 Requests That Meet
=====================

The outcome wherever two requests can meet on one address or resource is given
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - SQ tail doorbell against a fetch of the same SQ in progress
     - The fetch uses the tail it read at issue. The new tail makes the SQ a
       candidate again after that fetch, so each entry up to the new tail is
       read once, in order. No entry is lost or read twice.
   * - Two completions for one CQ
     - They take consecutive CQ slots in an order the block chooses. Each slot
       is claimed by one completion and the phase follows the slot.
   * - CQ head doorbell against a completion waiting for space on that CQ
     - The completion sees the old or the new head. If it sees the CQ full, the
       doorbell makes it check again (section 5.7), so it is never left
       waiting with space free.
   * - Queue create against a host doorbell for that queue
     - The doorbell is either rejected with ABSENT or applied after the new
       queue's pointers were cleared. It is never applied and then cleared.
   * - Create SQ against an SQ tail doorbell of another SQ
     - Both take effect. The created SQ starts with tail 0, and the other SQ
       holds the written value (``regs_tail_clear``).
   * - SQ tail doorbell in the same cycle as DELETE_SQ of that SQ
     - The SQ is still valid, so the value is stored. No fetch of the SQ starts
       after the deleting state is set, and entries not yet fetched are not
       read.
   * - BAR0 and APB on the MSI-X table
     - Cannot meet, because firmware has no access to the table or PBA.
   * - BAR0 write of an MSI-X entry against a message lookup of that vector
     - The lookup sees each dword either before or after the write. The host
       must mask the vector before it changes the address or data, as the PCI
       Express Base Specification requires (section MSI-X Table Structure).
   * - MSI-X mask write against a queued message of that vector
     - A lookup after the write took effect sets the PBA bit. A lookup before it
       sends the message, and a later BAR0 read is held until its B response
       (section 9.3).
   * - ``msix_fn_mask`` or ``msix_enable`` change against a queued message
     - The value at the lookup decides.
   * - Unmask or ``msix_fn_mask`` fall against another message of that vector
     - The message queued by the unmask is dropped if the other message has
       cleared the PBA bit before it is queued. Otherwise it is looked up like
       any other message (section 9.2).
   * - Timed message against further entries of its CQ
     - A message requested and not yet queued also signals them and is queued
       after the last of them (section 9.1).
   * - SET_AGG against entries of that CQ
     - THR and CD apply from the next entry, TIME from the next entry that
       restarts the timer.
   * - Abort slot armed against a normal completion of its target
     - Whichever comes first decides whether the command is marked, and the
       slot state follows the status of the CQ entry (section 10.7). A marked
       command gives 0007h and ABORTED, or an error recorded earlier and
       COMPLETED. An unmarked command gives its own status and COMPLETED, or
       ABORTED when the back end returned 0007h after its own abort. The CQ
       entry status and the slot state agree unless the slot expired or was
       disarmed first.
   * - ``be_abort`` against a new descriptor that reuses the CID
     - The new command has a younger sequence number and is not hit, as long
       as the back end keeps the abort only within the limits of section 6.3.
       The next fence ends the abort before the numbers wrap.
   * - Fence request against a descriptor presented on ``be_cmd``
     - The descriptor stays presented and may be taken before the fence. It
       was numbered before the request, so the aborts that the fence ends
       may still hit it. The next descriptor is presented after the fence's
       ``be_abort`` handshake.
   * - Abort request against a fence of the open window
     - A request of kind 2 or 1 held while the fence waits enters the queue
       first and is ended by that fence. A slot request held while the fence
       waits enters after it and opens the next window, so the fence waits
       for at most the two requests of kinds 2 and 1.
   * - ``be_done`` against a slot held by the block
     - The command completes only after the held slot was taken and returned.
       The context is not reused before that.
   * - ``be_done`` against a chunk return of the same command
     - Either order. The completion point is reached after both.
   * - Firmware completion against a CC.EN clear
     - A completion taken before cycle r of the disable posts a CQ entry if
       it claims a CQ slot before cycle r, otherwise it is freed without one.
       One taken from cycle r on is freed without a CQ entry. One written
       after the disable ended finds the context free and is dropped.
   * - Firmware completion against a DMA request of the same context
     - The completion point waits for FWCPL_NDMA returns, so the order of the
       two writes is free.
   * - DELETE_SQ against commands of that SQ at all stages
     - As section 10.5. Each gets at most one CQ entry, and an entry that is
       written reaches host memory before the Delete I/O Submission Queue
       completion.
   * - SQ tail doorbell during a deletion of that SQ
     - The value is stored and starts no fetch. After the deletion has ended
       the write fails with ABSENT.
   * - CQ head doorbell against DELETE_CQ of that CQ
     - A doorbell that took effect before the CQ became invalid is accepted or
       refused on its value. Any later one fails with ABSENT, also one that
       was already past its valid check. No doorbell reaches a CQ created
       again with the same QID.
   * - DELETE_CQ against CREATE_SQ naming it
     - Primitives run one at a time, so the first started decides.
   * - Firmware primitive against the enable or disable sequence
     - They run one at a time in the order they start. A DELETE_SQ holds the
       others back until its deletion has ended.
   * - Namespace table write against a command being parsed
     - Firmware changes the size and format only while the namespace is
       inactive, so the command sees an inactive namespace or a whole entry.
   * - ARB write against arbitration
     - Applies from the next decision.
   * - AGG_TICK write against a running timer
     - A different value restarts the tick count. The current value written
       again has no effect.
   * - Two controller events in one cycle
     - They take effect lowest EVT_STATUS bit first (section 4.3).
   * - SHN_ACK against the CC write that starts a normal shutdown
     - An acknowledge written before CSTS.SHST reads 01b is ignored. From that
       cycle it belongs to the shutdown and is refused while the mailbox holds
       or takes an entry (sections 4.3 and 10.3).
   * - CC write against a doorbell write
     - BAR0 writes take effect in arrival order.
   * - Enable against the block's initialisation after reset
     - The enable waits for the initialisation.
   * - Two abort slots matching one command
     - Both move to ABORTED (or both to COMPLETED).

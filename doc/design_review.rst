=============
Design Review
=============

1 Findings
==========

The architecture was reviewed twice before design work, by reviewers who had
only the requirements and the plan. Each finding below is a concrete case that
failed under the plan, with its severity and the fix now in the design. Rows
DR-1 to DR-11 come from the first review and rows DR-12 to DR-16 from the
second. No finding eased a requirement or a target.

The last column names the test or run that covers the finding. A test marked
"not written yet" is planned under that name and has no code so far.

.. list-table::
   :header-rows: 1
   :widths: 6 32 10 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A Write is given a reused context while its PRP row write still waits
       behind list traffic. The back end returns a slot at once, the chunk
       resolves against the previous owner's PRP1, and another command's host
       data reaches flash. A late list read of the old command can also fill
       the new owner's window.
     - High, data corruption
     - Every entry passes the PRP walker, which writes the PRP row before it
       releases the descriptor or mailbox entry. A list read belongs to a
       chunk, and the chunk is not passed on until the read has landed.
     - ``dr01_prp_row_before_descriptor`` (not written yet), and an assertion
       that no PRP row is read between allocation and its write
   * - DR-2
     - ``be_done`` overtakes a ``be_slot`` held back by a full chunk pipeline.
       The command completes, its context is reused, and the late slot is
       counted and moved against the new owner.
     - High, data corruption
     - ``be_done`` carries the number of slots sent. The tracker completes a
       command only when that many slots have been received and returned.
     - ``dr02_done_before_last_slot`` with success, error and abort statuses
       (not written yet)
   * - DR-3
     - Identify, Get Log Page and Dataset Management need data transfer, but
       firmware has no way to start one through the block. The data never
       moves, or it bypasses the write ID and the CQ entry overtakes it.
     - High, missed requirement
     - Firmware DMA requests over APB enter the chunk pipeline at the tracker.
       A firmware completion states how many requests it issued and waits for
       their return.
     - ``dr03_identify_through_firmware`` (not written yet)
   * - DR-4
     - Firmware completes context 17 while it is a hardware Read in flight.
       The CQ entry goes out before the data and the context is freed twice.
     - High, broken ownership
     - Each context row holds an owner state. A firmware completion for a
       context that firmware does not hold is dropped and reported.
     - ``dr04_stray_firmware_completion`` (not written yet), and a formal
       property on exclusive ownership with an unconstrained APB
   * - DR-5
     - An SQ fetch returns DECERR and the zeroed entries parse as commands,
       complete a live CID or move data to arbitrary addresses. Separately, a
       Write chunk that passed the tracker before its own read failed is
       returned as good data.
     - High, data corruption
     - Staging slots carry the response. A poisoned slot is dropped with its
       credit and count returned and the SQ head held, and CSTS.CFS is set.
       The chunk tracker keeps an error bit per chunk that drives
       ``be_chunk_err``.
     - ``dr05_sq_fetch_error`` and ``dr05_slverr_mid_write`` (not written yet)
   * - DR-6
     - An SQ is deleted while its CQ is full and the host waits for the Delete
       SQ completion before it consumes entries. The aborted commands wait for
       CQ space forever and the deletion never ends. An abrupt shutdown hangs
       the same way.
     - High, hang
     - Completion records wait on per-SQ lists. Records of a deleting SQ are
       freed without a CQ entry. An abrupt shutdown drains like a disable.
     - ``dr06_delete_sq_cq_full`` and ``dr06_abrupt_shutdown_cq_full`` (not
       written yet)
   * - DR-7
     - Delete SQ meets a fetch already past its attribute read, or an entry
       between the staging ring and the allocator. Both counters read zero
       while an entry is in flight, and its completion later reaches a
       re-created SQ.
     - High, stray completion
     - One in-flight count per SQ is raised at fetch issue, in the cycle the
       deleting bit is sampled. The deletion ends only when the SQ has no fetch
       in progress and its count is zero.
     - ``dr07_delete_races_fetch`` (not written yet), and a formal property on
       the in-flight count
   * - DR-8
     - The host leaves one CQ full. Every context parks on it, the staging
       ring stalls on allocation, and the admin queue stops too, so the host
       can neither abort nor delete.
     - High, hang
     - Context credits are taken at fetch, so allocation never waits. A
       reserve of contexts is kept for the admin queue.
     - ``dr08_cq_full_admin_progress`` (not written yet)
   * - DR-9
     - A 128 KiB Write with a dword-offset PRP1 needs two buffer beats per host
       beat, which caps the read channel at 16 bytes per cycle against the
       target of 22.
     - High, target missed
     - A per-tag residue store merges consecutive beats of one tag, so every
       host beat costs one buffer beat.
     - Performance run ``perf_seq_write_dword_offset`` (not written yet)
   * - DR-10
     - The plan's own storage came to about 22,400 flip-flops before any
       control logic, 93% of the 24,000 limit.
     - High, budget
     - The free list is a 512 x 8 macro with a flop prefetch. Pending-list
       links live in the completion record rows and aggregation settings in the
       queue attribute rows.
     - Synthesis run (``make synth``) reporting fewer than 24,000 flip-flops
       (not run yet)
   * - DR-11
     - The MSI-X table is a macro without reset, so Vector Control reads an
       unknown or stale unmasked value after reset and a message can go to a
       stale address.
     - Medium, conformance
     - The 33 mask bits are flops that reset to masked.
     - ``dr11_msix_mask_after_reset``, reading every Vector Control in the
       first cycle after reset and after a reset in mid-traffic (not written
       yet)
   * - DR-12
     - Firmware arms an abort slot for SQID 3, CID 9. The target completes
       before any checkpoint sees the slot, the host reuses CID 9, and the
       slot aborts the new command. A ``be_abort`` that is delayed in the back
       end hits a new descriptor with the same SQID and CID in the same way.
     - High, wrong command aborted
     - Every fetched entry gets a 16-bit sequence number, kept in its context
       and sent with the descriptor. A slot and a ``be_abort`` carry the Abort
       command's own number and hit only older commands. A slot expires after
       16,384 further entries.
     - ``dr12_abort_cid_reuse`` (not written yet)
   * - DR-13
     - An abrupt shutdown clears CSTS.RDY while CC.EN is still 1, which the
       host reads as a controller failure. CSTS.SHST reports 10b before
       firmware has acknowledged, so the host may remove power while firmware
       is still saving its state.
     - High, conformance and data loss
     - CSTS.RDY stays 1 while CC.EN is 1 and the queues stay in place.
       CSTS.SHST becomes 10b only after the drain has ended and firmware has
       written its shutdown acknowledge.
     - ``dr13_abrupt_shutdown_ack`` (not written yet)
   * - DR-14
     - Firmware holds four Asynchronous Event Requests, which use up a reserve
       of four admin contexts. With the I/O contexts parked on a full CQ, the
       next admin command finds no context and the admin queue hangs.
     - High, hang
     - The admin reserve is the AER limit plus four (8 contexts). I/O commands
       in flight are held to 248 at all times by the credit check at fetch.
     - ``dr14_aer_reserve_cq_full`` (not written yet), and a formal bound on
       I/O contexts in flight
   * - DR-15
     - A message is queued for a vector, the host masks the vector and moves
       its address, and the queued message then goes out to the old address.
     - High, host memory corruption
     - Mask, MSI-X Enable and the table entry are read when the message
       reaches the head of the host write queue. A BAR0 read is answered only
       after every message looked up before it has its B response.
     - ``dr15_mask_move_vector`` (not written yet)
   * - DR-16
     - The block is reset alone in mid-traffic. Read data and write responses
       of the old transfers meet reused tags, staging slots and contexts, and
       the back end returns old slots, so host memory and flash data are
       corrupted.
     - High, data corruption
     - The specification requires the host bridge, buffer interconnect and
       back end to be reset with ``rst_n``. A bound checker flags any response
       with no outstanding request.
     - ``dr16_reset_mid_traffic`` for a full reset in mid-traffic, and
       ``dr16_stale_response_flagged`` for the checker (not written yet)

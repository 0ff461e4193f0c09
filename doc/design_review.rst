.. ============================================================================
.. design_review.rst
.. Findings of the architecture reviews
.. ============================================================================

=============
Design Review
=============

1 Findings
==========

The architecture was reviewed twice before design work, by reviewers who had
only the requirements and the plan. Each finding below is a concrete case that
failed under the plan, with its severity and the fix now in the design. Rows
DR-1 to DR-11 come from the first review and rows DR-12 to DR-16 from the
second. Rows DR-17 to DR-26 come from two reviews of the change that moved
per-queue state into RAM rows, one of the plan before the change and one of
the plan as the change was being built. Rows DR-27 to DR-29 record
weaknesses found while the block was built and tested, after those reviews.
No finding eased a requirement or a target.

The last column names the tests, bound checker assertions, proofs and runs
that exercise the failing case. Top-level tests are those of the top-level
test list, and unit tests those of the unit makefiles. Where a check is only
partly covered, the cell says what is missing. Apart from the synthesis
figure, the table reports no results.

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
     - Top-level test ``dr01_prp_row_before_descriptor``, in which short
       commands reuse contexts and the back end answers each descriptor at once
       while long PRP lists keep the walker busy. Unit test ``prp_reuse``
       (three contexts). The csh_prp_chk assertions ``a_bedesc_after_row`` and
       ``a_mbox_after_row``, and ``a_no_pointer_read_while_open``,
       ``a_no_window_read_while_open`` and ``a_no_fill_while_open``, which
       forbid a row read or a list fill for a context whose row is not yet
       written. Their window opens when the dispatch is offered to the walker,
       not at allocation.
   * - DR-2
     - ``be_done`` overtakes a ``be_slot`` held back by a full chunk pipeline.
       The command completes, its context is reused, and the late slot is
       counted and moved against the new owner.
     - High, data corruption
     - ``be_done`` carries the number of slots sent. The tracker completes a
       command only when that many slots have been received and returned.
     - Top-level test ``dr02_done_before_slot``, in which the back end sends
       every ``be_done`` early, with success, an error status, a media error on
       a slot and an abort. The csh_be_chk assertions ``a_done_counts_slots``
       and ``a_slot_after_descriptor``.
   * - DR-3
     - Identify, Get Log Page and Dataset Management need data transfer, but
       firmware has no way to start one through the block. The data never
       moves, or it bypasses the write ID and the CQ entry overtakes it.
     - High, missed requirement
     - Firmware DMA requests over APB enter the chunk pipeline at the tracker.
       A firmware completion states how many requests it issued and waits for
       their return.
     - Top-level tests ``identify_fw_dma`` (Identify through firmware DMA at a
       page and at dword offsets, data checked in host memory, CQ entry checked
       against the B responses of the data), ``fw_dma_identify`` (Identify
       beside Read traffic on a throttled host write channel, host memory
       compared in the cycle the CQ entry lands) and ``fw_dma_to_buffer``
       (firmware image downloads of 512 bytes to 256 KiB over PRP1, PRP2, a
       list and a chained list, moved from host to buffer and compared in the
       buffer, and one download each with a host read error and a buffer write
       error). Unit test ``cmd_firmware``.
   * - DR-4
     - Firmware completes context 17 while it is a hardware Read in flight.
       The CQ entry goes out before the data and the context is freed twice.
     - High, broken ownership
     - Each context row holds an owner state. A firmware completion for a
       context that firmware does not hold is dropped and reported.
     - Top-level test ``fw_stray_completion`` (a firmware completion for the
       context of a Read held at the back end, and one for a free context).
       Unit test ``cmd_firmware`` with stray completions. Formal proof
       ``cmd_owner`` at eight contexts, bounded at 26 cycles. Partly covered,
       because the proof drives the firmware completion input of csh_cmd
       freely, not the APB port.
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
     - Top-level tests ``sq_fetch_error`` (DECERR on SQ reads),
       ``slverr_mid_write`` (SLVERR on one host page of a 128 KiB Write, failed
       chunks returned with ``be_chunk_err`` and kept out of flash) and
       ``dr05_chunk_error_after_pass``, in which the failing read of a Write
       chunk returns 4,000 cycles after the slot of the chunk was taken, once
       on the last burst of a chunk and once on the first. The chunk must come
       back after the failing beat with ``be_chunk_err``, its LBAs must stay
       unwritten, and the command must complete with 0004h although its
       ``be_done`` reported success. Unit test ``fetch_error``.
   * - DR-6
     - An SQ is deleted while its CQ is full and the host waits for the Delete
       SQ completion before it consumes entries. The aborted commands wait for
       CQ space forever and the deletion never ends. An abrupt shutdown hangs
       the same way.
     - High, hang
     - Completion records wait on per-SQ lists. Records of a deleting SQ are
       freed without a CQ entry. An abrupt shutdown drains like a disable.
     - Top-level tests ``delete_sq_in_flight``, where the host holds the CQ
       full until the Delete I/O Submission Queue completion has arrived, and
       ``shutdown_abrupt``, where a CQ is left full with completions pending.
       Unit test ``cpl_delete``.
   * - DR-7
     - Delete SQ meets a fetch already past its attribute read, or an entry
       between the staging ring and the allocator. Both counters read zero
       while an entry is in flight, and its completion later reaches a
       re-created SQ.
     - High, stray completion
     - One in-flight count per SQ is raised at fetch issue, in the cycle the
       deleting bit is sampled. The deletion ends only when the SQ has no fetch
       in progress and its count is zero.
     - Unit test ``fetch_delete`` (deletion with an SQ read in flight, and a
       doorbell in the cycle the deleting bit rises). Formal proof
       ``fetch_bmc`` (``a_idle_ring``, ``a_idle_cmd``), bounded at 9 cycles,
       with the same assertions bound in every fetch test. Top-level test
       ``dr07_delete_sq_fetch_race``, which starts DELETE_SQ over APB 25
       times while a fetch of the same SQ is in flight, with a tail doorbell
       for four more entries written from 12 cycles before to 12 cycles after
       the GO write. The deletion must end only after the fetch has returned,
       no read of the SQ may start after the primitive, the racing doorbell
       must not raise DB_ERR, and no host access for the SQ, its CQ or its
       commands may follow the deletion. A doorbell after it must fail with
       ABSENT, and the SQ created again with the same QID completes 20 Reads.
       The sweep covers the cycle in which the deleting bit rises, but which
       offset lands in it is not visible at the ports.
   * - DR-8
     - The host leaves one CQ full. Every context parks on it, the staging
       ring stalls on allocation, and the admin queue stops too, so the host
       can neither abort nor delete.
     - High, hang
     - Context credits are taken at fetch, so allocation never waits. A
       reserve of contexts is kept for the admin queue.
     - Top-level tests ``dr08_admin_reserve``, ``aer_admin_reserve`` and
       ``random_reserve``. Unit test ``fetch_credits``.
   * - DR-9
     - A 128 KiB Write with a dword-offset PRP1 needs two buffer beats per host
       beat, which caps the read channel at 16 bytes per cycle against the
       target of 22.
     - High, target missed
     - A per-tag residue store merges consecutive beats of one tag, so every
       host beat costs one buffer beat.
     - Top-level test ``perf_seq_write_dword`` (128 KiB Writes on eight queues
       with PRP1 at dword offset 4 and a 320-cycle host read latency, against
       22 bytes per cycle). Unit tests ``dma_rd_perf_offset`` and
       ``prp_perf_offset``.
   * - DR-10
     - The plan's own storage came to about 22,400 flip-flops before any
       control logic, 93% of the 24,000 limit.
     - High, budget
     - The free list is a 512 x 8 macro with a flop prefetch. Pending-list
       links live in the completion record rows and aggregation settings in the
       queue attribute rows.
     - ``make synth``, which measured 19,503 flip-flops against the limit of
       24,000 (doc/synthesis.rst, section 4).
   * - DR-11
     - The MSI-X table is a macro without reset, so Vector Control reads an
       unknown or stale unmasked value after reset and a message can go to a
       stale address.
     - Medium, conformance
     - The 33 mask bits are flops that reset to masked.
     - Top-level tests ``dr11_mask_reset`` and ``reset_mid_traffic``, which
       read a Vector Control in the first cycle after a reset in mid-traffic
       and then all 33. The csh_irq_chk assertions ``a_mask_after_reset`` and
       ``a_pba_after_reset``, which check all vectors in that cycle. Unit test
       ``irq_reset``.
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
     - Top-level tests ``abort_cid_reuse`` (an Abort for CID 5 held in the
       mailbox while a Write reuses CID 5) and ``abort_hit``. Unit tests
       ``cmd_abort`` (slots aimed at live commands and at entries still to
       come, some of them younger than the slot) and ``fw_abort`` (expiry at
       16,384 entries).
   * - DR-13
     - An abrupt shutdown clears CSTS.RDY while CC.EN is still 1, which the
       host reads as a controller failure. CSTS.SHST reports 10b before
       firmware has acknowledged, so the host may remove power while firmware
       is still saving its state.
     - High, conformance and data loss
     - CSTS.RDY stays 1 while CC.EN is 1 and the queues stay in place.
       CSTS.SHST becomes 10b only after the drain has ended and firmware has
       written its shutdown acknowledge.
     - Top-level tests ``shutdown_abrupt`` and ``shutdown_normal``. Unit test
       ``regs_shutdown``. The csh_regs_chk assertion ``a_shst_done_after_ack``.
   * - DR-14
     - Firmware holds four Asynchronous Event Requests, which use up a reserve
       of four admin contexts. With the I/O contexts parked on a full CQ, the
       next admin command finds no context and the admin queue hangs.
     - High, hang
     - The admin reserve is the AER limit plus four (8 contexts). I/O commands
       in flight are held to 248 at all times by the credit check at fetch.
     - Top-level test ``aer_admin_reserve`` (four AERs held by firmware and
       every I/O context held behind a full CQ). Unit test ``fetch_credits``.
       The csh_fetch_chk assertion ``a_io_bound``. Partly covered, because the
       formal bound on I/O contexts in flight was not written. The bound is
       checked in simulation only.
   * - DR-15
     - A message is queued for a vector, the host masks the vector and moves
       its address, and the queued message then goes out to the old address.
     - High, host memory corruption
     - Mask, MSI-X Enable and the table entry are read when the message
       reaches the head of the host write queue. A BAR0 read is answered only
       after every message looked up before it has its B response.
     - Top-level test ``msix_mask_queued`` (mask, read back and move the
       address of a vector under traffic). The csh_regs_chk assertion
       ``a_read_held``. Unit test ``irq_mask``.
   * - DR-16
     - The block is reset alone in mid-traffic. Read data and write responses
       of the old transfers meet reused tags, staging slots and contexts, and
       the back end returns old slots, so host memory and flash data are
       corrupted.
     - High, data corruption
     - The specification requires the host bridge, buffer interconnect and
       back end to be reset with ``rst_n``. A bound checker flags any response
       with no outstanding request.
     - Top-level tests ``reset_mid_traffic`` and ``reset_block_stale`` (full
       reset with host and back-end transfers in flight). The csh_axi_chk
       checks for an R beat or B response with no request outstanding, and the
       csh_be_chk assertions ``a_slot_after_descriptor`` and
       ``a_done_for_live``. Top-level test ``dr16_stale_response`` resets the
       whole system after traffic and injects a host R beat, a host B response
       and a ``be_done`` with no request behind them, each after its own reset.
       A stale transfer that the block takes must be flagged by a bound
       checker, which the test reads from the simulator error count with the
       error limit raised for that window only. One that the block does not
       take, because its ready stays low, needs no flag. Partly covered,
       because a stale B response held until the next write of the block
       would be taken as the response of that write, which no checker that
       counts outstanding requests can tell apart. A stale slot is not
       injected.
   * - DR-17
     - SQ 7 has two slots and one command, which fails the namespace check
       and reaches the completion engine at once. Its SQ head advance, sent as
       a message of its own, still waits behind eight advances of SQ 5, so the
       CQ entry reports SQHD 0. No later entry reports head 1, and the host
       sees SQ 7 full for good.
     - High, hang
     - No head message passes from ``csh_fetch`` to ``csh_cpl``. Every
       completion record carries the head that covers its own entry (DR-19
       gives the final form), and ``csh_cpl`` sets its head copy at link.
     - Top-level test ``dr17_sq_head_lag``, in which 40 commands on a
       two-slot SQ fail the namespace check while another SQ drains
       eight-entry fetches, and the reference model checks that every SQHD
       lies past its own slot. Unit tests ``cpl_dr17_size2`` and ``cpl_dr17_order``. The
       csh_cpl_chk assertions on SQHD.
   * - DR-18
     - ``csh_cpl`` posts a burst after a CQ head doorbell and sends frees to
       ``csh_fetch``, while the fetch row pipeline waits to send messages that
       ``csh_cpl`` is too busy to take. Both message FIFOs fill and nothing
       moves again.
     - High, hang
     - An operation enters a row pipeline only with the place of its
       outgoing message reserved. ``csh_fetch`` takes one free per cycle with
       no backpressure and applies it in its own retire pipeline. The argument
       is in section 7 of doc/architecture.rst.
     - Top-level test ``dr18_cq_release_burst`` (a head doorbell releases a
       full CQ with 96 commands pending on two SQs while a third SQ drains
       eight-entry fetches). Unit tests ``fetch_free_burst`` and
       ``cpl_db_in_post``.
   * - DR-19
     - A command stays in flight (an Asynchronous Event Request held by
       firmware, a read retry) while its SQ wraps and 2\ :sup:`15` further
       entries are fetched. Its 16-bit sequence number then compares as
       newer than the record that last moved the head copy, so the head moves
       backwards or past entries not yet fetched. The host overwrites
       unfetched entries or sees the SQ full for good.
     - High, data corruption and hang
     - ``csh_cmd`` keeps the slot of the newest accepted entry of each SQ in a
       RAM row, written at every acceptance, and stamps every completion
       record with it. Stamps of one SQ never go backwards, so ``csh_cpl``
       sets its head copy to the slot after the stamp without a compare.
     - Unit test ``cmd_stamp`` and the csh_cmd_chk assertion
       ``a_stamp_newest``. Unit test ``cpl_head_laps`` (one record held while
       its SQ wraps four times) and the csh_cpl_chk assertions
       ``a_sqhd_is_copy`` and ``a_head_forward``. Top-level test
       ``random_mixed`` on the seeds of the top-level list (``make test``).
   * - DR-20
     - Without a starting value for the last-mover sequence number after
       Create SQ, the first record of a new SQ can compare as older and leave
       SQHD at 0, so a two-slot SQ looks full again.
     - High, hang
     - Removed with the sequence compare of DR-19. Create SQ sets the head
       copy to 0, and every record moves it.
     - Top-level tests ``queue_primitives`` (re-created QIDs) and
       ``dr17_sq_head_lag``.
   * - DR-21
     - A free for SQ 3 arrives while a pick of SQ 3 is between its row read
       and its row write. The free writes the in-flight count, and the pick
       then writes its own stale sum over it, so the count never reaches zero
       and Delete I/O SQ never completes, or reaches zero too early.
     - High, hang or stray completion
     - The issued count and the retired count sit in separate rows. Picks
       write the issued count only, frees and drops the retired count in a
       one-cycle pipeline with forwarding, and the in-flight count is their
       difference.
     - Unit test ``fetch_row_meet`` (3,230 issues in the cycle of a free of
       their SQ). The csh_fetch_chk assertions ``a_retire_count`` and
       ``a_idle_exact``.
   * - DR-22
     - A pick reads tail 4 and issues entries 0 to 3. A doorbell moving the
       tail to 6 lands after the tail read. The write-back finds the queue
       emptied and clears its pending bit, so entries 4 and 5 are never
       fetched.
     - High, hang
     - The pending bit is cleared only by a pick that found no entry, with no
       recheck bit and no doorbell event in that cycle. A set wins over a
       clear.
     - Unit test ``fetch_db_race`` (a doorbell at every offset from 0 to 10
       cycles after a pick of the same SQ). Top-level test ``random_mixed``.
   * - DR-23
     - The SQ and CQ rows of ``csh_cpl`` are planned as one 33 x 64 RAM, but
       together they need 87 bits, and a post that needs both rows would take
       two reads of one port.
     - Medium, budget
     - SQ rows and CQ rows sit in two RAMs, read in the same cycle. The
       pending-list links have a RAM of their own, because the record macro
       has no write mask.
     - The csh_cpl unit tests, in which every CQ entry is posted with both
       rows read in one cycle.
   * - DR-24
     - SQ 1 has 500 records pending on CQ 1. Each post holds the CQ row and
       the scheduler picks SQ 1 again at once, so a CQ head doorbell waits
       behind hundreds of posts and holds every BAR0 write behind it.
     - Medium, throughput
     - No post issues while a CQ head doorbell waits.
     - Unit test ``cpl_db_in_post``. Top-level test ``dr18_cq_release_burst``.
   * - DR-25
     - A CQ is deleted while it is armed for aggregation, and the sweep later
       sends its vector. A re-created CQ inherits the old count and deadline.
     - Low, spurious interrupt
     - Create CQ and Delete CQ clear the armed bit, and an unarmed CQ reads
       its count as zero.
     - Top-level test ``dr25_armed_cq_delete``, in which an I/O CQ with
       three entries waiting for their timed message is deleted and created
       again with the same vector, once after its old deadline and once
       before it. No message may come from the old arming, and the new CQ
       signals five entries by one timed message counted from its own first
       entry. Unit test ``irq_sweep``.
   * - DR-26
     - The scheduler cannot see each SQ's CQ, which sits in a RAM row, so
       with 31 SQs on a full CQ it makes 31 wasted passes for every post to
       another CQ.
     - Low, throughput
     - A post whose CQ is full, busy or parked sets a wait bit on its SQ,
       which keeps the SQ out of the scheduler until a CQ is released.
     - Top-level test ``cq_full_pending``. Unit tests of csh_cpl.
   * - DR-27
     - The parser waits on a slow back end and the staging ring stays full.
       One slot frees, and four picks leave the arbiter in consecutive
       cycles. The first takes the slot at issue, and the other three find
       the ring full, fetch nothing and lose their round-robin turn. Shares
       within a class then follow the timing of the ring, not the weights.
     - Medium, fairness
     - Each pick holds ring slots for a whole read at its own burst limit
       from the arbiter to issue, and a pick is made only while the free
       slots cover those held plus one more burst. A pick never fetches
       nothing for lack of ring space, and the ring never cuts a read.
     - Top-level tests ``arb_rr_ring_limit`` and ``arb_wrr_ring_limit``
       (Flushes only, back end taking one descriptor in about ten cycles,
       fewer than 200 entries in flight, shares within 2% of the weights at
       bursts of 1, 4 and 8). The csh_fetch_chk assertions ``a_ring_held``,
       ``a_ring_fits`` and ``a_pick_fetches``, in every fetch unit test and
       top-level test.
   * - DR-28
     - The host writes a CQ head doorbell while firmware deletes that CQ.
       ``csh_regs`` finds the CQ valid, the deletion follows, and
       ``csh_cpl`` finds the CQ gone, leaves its row and answers ok. The
       write is accepted with no report, although the CQ no longer exists
       when the write takes effect, and a value beyond the posted entries is
       not reported either.
     - Low, missed error report
     - ``csh_regs`` watches the queue events from the valid check until the
       answer of ``csh_cpl`` and fails a doorbell whose CQ was deleted or
       invalidated in between with ABSENT.
     - Top-level test ``doorbell_cq_delete_race`` (a head doorbell beyond
       the posted entries against DELETE_CQ, the GO write swept from 16
       cycles before to 16 after the BAR0 write, one DB_ERR with BEYOND or
       ABSENT required each time and both outcomes reached, then the pair
       created again and used). The csh_regs_chk assertions
       ``a_gone_reported`` and ``a_refusal_reported``.
   * - DR-29
     - Create SQ, Invalidate and Create SQ of one SQ follow each other while
       the row read port is held, and the second Create SQ arrives in the
       cycle in which the row read of the first leaves. Two row reads of
       the SQ are then in the pipeline, and after the first has rewritten
       the row a pick can read the old pointer before the second clears it.
     - Medium, stale SQ pointer after re-creation
     - ``fetch_create_rd_req`` waits while the SQ is busy, so the second row
       read leaves only after the first has come back.
     - Proof fetch_bmc (``a_busy_ops``, no rule on repeated Create SQ in
       the wrapper), which found the case at step 5 before the fix.

Rows DR-30 to DR-36 come from a review of the PRP lookup pipeline of the
architecture (section 4.1) by a reviewer who had only the requirements, the
architecture and the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 32 10 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-30
     - A 64 KiB Read with PRP1 at offset 0 and its list at PRP2 offset 0.
       Chunk 1 misses line 0 and issues a two-beat read, and chunk 2 waits
       on it. The host answers both beats with DECERR and zero data. Had the
       beats filled the window, chunk 2 would hit page 0 and write 4 KiB to
       host address 0. The walker never wrote an errored beat, but it left
       the line empty, so chunk 2 read it again and moved its data after the
       command had failed.
     - High, data corruption (as planned), remaining chunks moving data (as
       built)
     - A beat with an error response writes its line with an error bit set,
       and a chain pointer line also marks the chained pointer row. Its
       entries are never used. A chunk that needs an entry of that line, or
       the chain pointer, fails with Data Transfer Error and reads nothing.
     - Unit test ``prp_list_err_once`` (one command per failing beat, the
       first read of line 0 or of line 1 failing and every later read of it
       good, chunks waiting on both lines when the read lands, nine failed
       chunks and four list reads required), which fails without the fix.
       Unit tests ``prp_errors`` and ``prp_random``. Top-level tests
       ``prp_list_read_error`` and ``random_errors``.
   * - DR-31
     - A 256 KiB Write with PRP1 at offset 200h and PRP2 at X + 0EF8h, with
       the chain pointer at X + 0FF8h. Chunk 32 needs entry 31 in line
       X + 0FE0h and entry 32 in line Y + 000h. If a two-beat read of
       Y + 000h filled both banks it would evict X + 0FE0h, and the chunk
       could read the two lines in turn forever while it keeps the window,
       so chunks 33 to 63 would wait forever.
     - High, hang (as planned)
     - None needed in the RTL. A line is placed in the bank given by its
       address bit 5, so the two lines sit in banks 1 and 0. The chain read
       is one beat, and the read of Y + 000h is one beat because entry 31
       already hits. The chunk owns the window between its landings and its
       passes through S5. The placement rule is now stated in section 4.1.
     - Unit test ``prp_chain`` (chunks whose two entries lie on both list
       pages, and chain pointer reads, both required). Top-level tests
       ``prp_chain_across_page`` and ``prp_list_offset_chain``.
   * - DR-32
     - The mailbox is full. Firmware pops A, dispatch B fills the mailbox
       again, and dispatch C writes its PRP row and waits on
       ``prp_mbox_ready``. Firmware issues the DMA for A and waits for its
       return before it completes A. If a waiting dispatch stopped takes, the
       chunk of A would never leave. A back end that holds ``be_cmd_ready``
       low until Read slots return would deadlock the same way.
     - High, hang (as planned)
     - None needed in the RTL. Only a dispatch whose row write is still
       pending stops takes (``prp_disp_want`` and ``prp_look_take`` in
       csh_prp.v). Once the rows are written, a waiting dispatch holds only
       the handshake of the parser. The rule is now stated in section 4.1.
     - Unit test ``prp_desc_hold`` (``prp_bedesc_ready`` low for 600 of
       every 700 cycles and ``prp_mbox_ready`` for 800 of every 900, takes
       and chunk outputs beside a waiting written dispatch required). No
       top-level test holds a full mailbox while firmware waits on a DMA.
   * - DR-33
     - Chunk 1 of a Read waits about 330 cycles for its list read.
       Meanwhile chunk 0 returns with a buffer error, or DELETE_SQ or an
       abort slot marks the command. Chunk 1 leaves after its read lands and
       its 4 KiB is written to the host, although the specification says
       that the remaining chunks move no data.
     - Medium, specification mismatch
     - ``csh_cmd`` keeps a recorded-error flag per context, set in the cycle
       the tracker writes the first error or abort and cleared by the next
       allocation, and drives it on ``cmd_ctx_err``. The PRP walker reads it
       in S5 and in its list request register, and the movers read it per
       chunk entry where the AR register is loaded, so no AR of a new burst
       is first asserted at r + 3 or later (architecture, section 4.2). A
       stopped chunk is returned once, and the tracker reports it with the
       recorded error.
     - Unit tests ``prp_drop_wait`` (chunks waiting on list reads dropped
       after landing, waiting reads withdrawn), ``dma_rd_drop`` and
       ``dma_wr_drop`` (queued chunks flagged, dropped whole or part way,
       each returned once), with the window asserted in csh_prp_chk,
       csh_dma_rd_chk and csh_dma_wr_chk and the flag in csh_cmd_chk.
       Top-level tests ``dr33_list_wait_buf_error``,
       ``dr33_list_wait_delete_sq``, ``dr33_list_wait_abort`` and
       ``dr33_write_list_wait_error``, written from the specification, fail
       on the RTL before the fix and pass with it. In every top-level test
       the reference model checks that no burst of a command starts 8 or
       more cycles after its first ``be_chunk_err``. Before the fix this
       check failed 19 of the 30 other top-level tests run, among them
       ``random_mixed``, ``random_errors``, ``buf_read_error`` and
       ``delete_sq_in_flight``. With the fix those 30 and 18 more pass.
       Top-level tests ``dr33_list_wait_disable``,
       ``dr33_list_wait_shutdown`` and ``dr33_write_list_wait_disable``
       stop the controller in 32 rounds while chunks wait on a PRP list and
       check the window from the CC write. They also pass on a copy without
       the change that makes a stop set every flag and mark the completing
       chunk, so they do not show that change.
   * - DR-34
     - Entries 1 to 3 hold chunks of other contexts that keep missing. Entry
       0 is taken at cycle t and a list beat lands at t + 1, so S3 cannot
       read, S2 holds and entry 0 is sent back from S1. A host that times its
       beats this way sends entry 0 back forever, and its waiters starve if
       it owns a window.
     - Medium, starvation
     - No chunk is taken in the cycle in which a beat arrives from csh_dma.
       The beat is registered once before it writes the window, so S1 is
       empty in every landing cycle.
     - Unit test ``prp_land_race`` (list beats landing with S2 and S3 full
       required), which fails without the fix, and the check in every PRP
       unit test that no chunk is sent back from S1 in a landing cycle. The
       csh_prp_chk assertion ``a_no_take_before_landing``.
   * - DR-35
     - The beat for line X + 0FE0h writes the data and tag of bank 1 and the
       chained pointer in one cycle. If the chained pointer or a tag shared a
       macro word with the pointer row or with the other bank, the write
       would destroy PRP1, PRP2 or the other tag, because the macros have no
       write mask.
     - Medium, gap in the plan
     - None needed in the RTL. Pointers, chained pointer and the two banks
       are four RAMs, each written a whole row at a time, and the pointer
       row is written only by the dispatch. The layout is now a table in
       section 4.1.
     - Unit tests ``prp_chain`` and ``prp_disp_behind``, which compare every
       segment with the reference walk. Top-level test
       ``prp_chain_across_page``.
   * - DR-36
     - The budget omits list misses. A 128 KiB Write at a 320-cycle host
       latency misses at chunks 1, 9, 17 and 25, and chunks 2 to 4 fill the
       other entries and wait, so nothing leaves for about 330 cycles. With
       slots alternating between two list lines every chunk misses, giving
       12.4 bytes per cycle for one command. S5 was also thought to hold a
       hit while only the request register is full.
     - Medium, throughput
     - S5 holds a hit only for the output register and a miss only for the
       request register (``prp_eng_out`` and ``prp_eng_fill`` in
       csh_prp_lookup.v). The budget now states that csh_dma holds eight
       chunks per direction and that several commands are in flight. The
       walker keeps four entries.
     - Top-level tests ``perf_seq_write`` (slots in order) and
       ``perf_seq_write_shuffle`` (slots shuffled). Unit tests ``prp_perf``
       and ``prp_perf_shuffle``.

Rows DR-37 to DR-42 come from a review of the recorded-error flags
(architecture, section 4.2) by a reviewer who had only the requirements, the
architecture and the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 32 10 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-37
     - A Read chunk with PRP1 at offset 0 has its one segment of eight host
       bursts queued to the host writer. The buffer reads of bursts 0 and 1
       have started when a failed host write of chunk 2 records 0004h in
       cycle r. Bursts 2 to 7 leave the splitter without a buffer read, but
       their host AWs, queued on write ID 0 behind CQ entries, reach the port
       long after r + 8 with all strobes clear.
     - Medium, specification mismatch (as planned)
     - A gate between the host burst splitter and the host write queue
       (``csh_dma_wr_gate``) holds each host burst of a Read chunk until the
       buffer burst of its first byte is taken. It is issued if that buffer
       read started and dropped whole, with no AW or W, if it was skipped.
       A host burst that also holds bytes of a skipped buffer burst goes out
       with their strobes clear, because its buffer read began before the
       window. The realigner walks a dropped burst without W beats.
     - Unit tests ``dma_wr_drop`` and ``dma_wr_drop_split`` (every data AW
       after the buffer read of its first byte, host bursts sent equal to
       those whose first byte was read), which fail without the gate.
       csh_dma_wr_chk assertions on the AW order and the W beat count.
       Top-level tests of DR-33.
   * - DR-38
     - PRP1 at offset 200h gives a chunk segments of 3,584 and 512 bytes. If
       the flag rose after segment 0 was queued and segment 1 never was, an
       empty buffer burst holding only segment 1 bytes would make the
       realigner send W beats with no AW, which the next AW on ID 0 would
       take as its data.
     - High, data corruption (in the plan as written)
     - None needed in the RTL. A chunk is dropped whole only before its
       first segment is queued, and after that its segments are queued to
       the buffer, host and realigner queues together, so the W beats and
       AWs of a chunk agree in count.
     - Unit test ``dma_wr_drop_split`` (chunks at offset 200h flagged at
       random times, segment 1 queued after the flag 13 times, WLAST checked
       against every AW). csh_dma_wr_chk assertion that no W beat appears
       without a burst.
   * - DR-39
     - A chunk misses in S5 in cycle r + 1 and loads the list request
       register with its flag set. If the read were offered to csh_dma with
       the flag ignored, it would be taken in r + 2 and its AR asserted in
       r + 3, and if it were withdrawn after the take, it could land after
       the context was allocated again and fill the new owner's window.
     - High, data corruption (in the plan as written)
     - None needed in the RTL. ``prp_hrd_valid`` is the request flop and
       not the registered flag, so a flagged read is never offered, and the
       channel drops valid only by withdrawal. csh_dma takes a list read
       straight into its host AR register, so no stage holds it before the
       port.
     - Unit test ``prp_drop_wait`` (25 waiting reads withdrawn). csh_prp_chk
       assertions that a read is withdrawn only when its context is flagged
       and that no list AR of a flagged context starts at r + 8 or later.
   * - DR-40
     - CC.EN is cleared while a Write has chunks 8 to 15 queued in
       csh_dma_rd with about 40 reads waiting for tags. The disable marks
       every command, but the flag rose only at a tracker row write, which
       the Write reaches at its next chunk return about 330 cycles later, so
       the 40 reads were still issued.
     - Medium, specification mismatch
     - A disable or abrupt shutdown sets every flag in the cycle after it
       starts and holds them set while it lasts. The tracker also marks the
       operation that reaches the completion point during a stop, because
       its last chunk may have been dropped and must come back with
       ``be_chunk_err``. Sections 10.2 and 10.7 of the interface
       specification state the cycle r of a disable.
     - Top-level tests ``cc_en_clear_mid_transfer``, ``shutdown_abrupt``
       and ``random_reset``, whose seed 4 returned a dropped last chunk
       without ``be_chunk_err`` before the tracker change. Unit tests
       ``cmd_abort`` and ``cmd_small`` (stop phases). csh_cmd_chk assertion
       ``a_err_flag_set_by_stop``.
   * - DR-41
     - The back end sends ``be_done`` with 0280h while two chunks of the
       Write still have reads queued. If the flag followed every nonzero
       status of the row, those chunks would be dropped and returned with
       ``be_chunk_err``, and a later host error could no longer outrank the
       done status. A nonzero FWCPL_STATUS written before the last firmware
       DMA would stop that DMA in the same way.
     - Medium, specification mismatch (in the plan as written)
     - None needed in the RTL. The row keeps the first recorded error in its
       own field, apart from the done and firmware statuses, and the flag
       and the tracker skip follow that field alone.
     - csh_cmd_chk assertion ``a_err_flag_follows_row``. Top-level test
       ``dr02_done_before_slot`` (done with an error status before the last
       slot).
   * - DR-42
     - The plan counted the flag flops but not the 256-to-1 selectors of
       each reader, about 20 of them and about 5,100 two-input cells, and
       each bit of ``cmd_ctx_err`` drives about 20 inputs in two units.
     - Low, gap in the plan (area)
     - Architecture section 4.2 gives the selector count. The selectors
       and the flag buffering are in the synthesis figures of this revision.
     - ``make synth`` (flip-flop and area figures of doc/synthesis.rst).

Rows DR-43 to DR-51 come from a review of the stop, the recorded-error
flags and the data path changes that came with them (architecture, sections
1, 3.1 and 4, and interface, sections 5.6 and 10.2 to 10.7) by a reviewer who
had only the requirements, the architecture and the interface specification.
None of them needed an RTL change. Each was checked against the RTL by a
test written from the corrected specification, top-level for DR-43 to DR-47
and unit-level for DR-48 to DR-51 unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 32 10 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-43
     - An SQ read of eight Writes is outstanding when CC.EN is cleared. The
       entries land after the stop has begun and are numbered from
       ``be_abort_seq`` on, so the abort of kind 2 misses them. Allocated,
       checked and dispatched like other entries, they would reach the back
       end, a slot of one of them would be dropped by its set flag, and the
       slot would come back without ``be_chunk_err`` although no host data
       reached it.
     - High, data corruption (in the plan as written)
     - None needed in the RTL. The parser samples ``regs_ctrl_stop`` when it
       takes an entry and marks an entry taken from r on with 0008h, so it
       is neither dispatched nor put in the mailbox and completes at its
       allocation. An entry taken before r is numbered below
       ``be_abort_seq``, and while the stop lasts the tracker marks every
       operation but an allocation. Architecture section 4.2 and interface
       sections 10.2 and 10.7 now say so.
     - Top-level test ``dr43_stop_fetch_landing`` (the SQ data landing from
       long after r to 90 cycles before it over ten disables and two abrupt
       shutdowns, the back end sending the slots of aborted commands, every
       descriptor after r required to be hit by the abort and every slot
       taken from r on to move nothing and come back flagged), which fails
       when the parser ignores the stop. Unit tests ``cmd_abort`` and
       ``cmd_small`` (stop phases, no dispatch of an entry taken during a
       stop). csh_cmd_chk assertion ``a_no_dispatch_in_stop``.
   * - DR-44
     - A disable starts while an SQ read is the only transfer outstanding.
       Had the idle condition held from the landing of the read until the
       parser took the first entry, the 4 idle cycles could pass in that gap.
       The stop would end, and the entries would be dispatched and run after
       DISABLED, or after SHST reads 10b in an abrupt shutdown.
     - Medium, host access after the drain (in the plan as written)
     - None needed in the RTL. ``fetch_idle`` is false while a pick, row
       read or SQ read is in progress, while a staging slot is reserved or
       filled and while the ring offers an entry to the parser, and the parser
       takes a context in the cycle in which it takes the entry, so
       ``cmd_idle`` is false from the next cycle. Interface sections 10.2 and
       10.3 now name the SQ reads and the staging ring in the idle condition.
     - csh_fetch_chk assertion ``a_idle_no_entry`` (``fetch_idle`` only with
       no entry between its issue and the parser, counted by the checker),
       which fails in unit tests ``fetch_basic`` and ``fetch_multi`` when the
       staging ring is left out of ``fetch_idle``. Top-level test
       ``dr43_stop_fetch_landing`` (no host access after CSTS reads RDY 0 or
       SHST 10b, the drain reported only after the SQ data landed, no
       descriptor escaping the abort), which does not detect that change in
       its timing.
   * - DR-45
     - The back end holds ``be_chunk_ready`` low. The last chunk of a command
       is returned in tracker S2 at r - 1 with ``be_chunk_err`` clear and
       waits in the output buffer and the ``csh_be`` skid. CC.EN is cleared,
       and the chunk is taken at r + 20 still clear, although the
       specification said that every chunk returned after r carries
       ``be_chunk_err``. The specification did not tie r of a stop to a port
       event either.
     - Medium, specification mismatch
     - None needed in the RTL, because a presented transfer is never changed
       and each such return has moved its chunk completely. Interface section
       10.2 now states the rule for returns formed from r on, bounds the
       clean returns after r by the returns held at cycle r (four), and places
       r of a stop 3 cycles after the BAR0 write that starts it. Architecture
       section 4.2 gives the output buffer and skid depths behind the bound.
     - Top-level test ``dr45_stop_held_returns`` (``be_chunk_ready`` held low
       under Reads until 40 cycles past r, at least one clean and one flagged
       return after r required, at most four clean ones and no clean one
       after a flagged one, each clean Read return checked by the reference
       model for all its bytes). The bound is also checked in
       ``dr43_stop_fetch_landing``, which takes r as 3 cycles after the write.
   * - DR-46
     - An 8 KiB Read gets ``be_done`` with 0281h while slot 1 is presented.
       If the flag followed every nonzero status of the row, chunk 1 would be
       skipped and the host would never get it, although interface section
       5.6 does not count a done status as a recorded error. A nonzero
       FWCPL_STATUS written while the command's firmware DMA is in flight
       would drop the DMA the same way. The plan also left the flag of an
       allocation marked by an abort slot undefined. The first two cases
       repeat DR-41.
     - Medium, specification mismatch (in the plan as written)
     - None needed in the RTL. The flag follows the error field of the row,
       which only the kinds listed in architecture section 4.2 write. The
       done status and FWCPL_STATUS have a field of their own. An allocation
       marked at the parser, by a slot, a deletion or a stop, writes its mark
       into the error field, keeps the flag set and completes at once.
     - Top-level test ``dr46_status_not_recorded`` (the done status taken
       before buffer reads of chunk 1 start, FWCPL_STATUS written before
       buffer reads of the Identify DMA start, all data required at the host
       with no flagged return, a DMA status of 0 and the two statuses in the
       CQ entries). csh_cmd_chk assertion ``a_err_flag_follows_row``, which
       covers allocations too. Unit test ``cmd_abort``, whose reference
       expects no dispatch of an entry matched by a slot. No top-level test
       arms a slot for an entry that is still in the staging ring.
   * - DR-47
     - A PRP list read is loaded into the request register of csh_prp in
       cycle r, offered in r + 1 and not taken, and withdrawn in r + 2
       because its context was flagged. The channel table called every
       channel with valid and ready a standard handshake, which forbids
       this, so a handshake checker written from the plan would fire. The
       plan also named no flag reader for list reads in csh_dma. A holding
       register there that waited for one of the four tags left to SQ and
       list reads would first assert the list AR hundreds of cycles after r.
     - Medium, specification mismatch (in the plan as written)
     - None needed in the RTL. Architecture section 4.3 and the channel
       table now state that ``prp_hrd_*`` is the one channel whose request
       is withdrawn, in the cycle after its context is flagged and only
       then, and that ``prp_hrd_ready`` is the grant of the AR arbiter of
       csh_dma_rd, high only while the AR register is empty and a tag is
       free, with the AR register loaded in that cycle, so csh_dma holds no
       list read. New assertions ``a_hrd_withdrawn_when_flagged``
       (csh_prp_chk) and ``a_prp_ready_on_request``, ``a_prp_take_free``
       and ``a_prp_take_loads_ar`` (csh_dma_rd_chk).
     - Top-level test ``path_list_withdraw``: an SQ fetch holds the AR
       register while the host takes no AR, a Write waits for its list
       read, and an abort slot marks it. All three chunks come back with
       ``be_chunk_err`` 22 to 28 cycles after the last APB write of the
       arm, with no AR on the list page, and cover point
       ``c_hrd_withdrawn`` is hit, which none of the other 25 top-level
       tests run with it reaches. Unit test ``prp_drop_wait``. The
       assertions above in every test that binds the checkers.
   * - DR-48
     - Entry 2 of csh_dma_wr takes a new Read chunk while ``prog_ofs_q``
       still holds 0 from reset or 3584 from its previous chunk, and the
       flag is set before buffer burst 0 leaves the splitter. Host burst 0,
       starting at 0, meets the release rule of the plan ("``prog_ofs_q``
       has reached that start") with ``prog_stop_q`` still clear and is
       issued. Burst 0 is then skipped, and the AW goes out with all strobes
       clear.
     - Low, specification mismatch (in the plan as written)
     - None needed in the RTL. csh_dma_wr_gate issues a host burst only
       when ``prog_seen_q`` is set and ``prog_ofs_q`` is at least its start,
       drops it when ``prog_stop_q`` is set and ``prog_stop_ofs_q`` is at
       most its start, counts a buffer burst taken without an AR as taken,
       and clears ``prog_seen_q`` and ``prog_stop_q`` when the entry takes a
       chunk. Architecture section 4.4 now states this.
     - Unit test ``dma_wr_drop_first`` (flags within 12 cycles of intake
       while buffer ARs wait, 13 first buffer bursts skipped with a host
       burst of the reused entry waiting in the gate at or below the old
       offset, none of them issued). With ``prog_seen_q`` taken out of the
       release, csh_dma_wr_chk assertion ``a_aw_after_ar`` fails in that
       test (run on a copy of the tree that was not kept). Unit tests
       ``dma_wr_drop`` and ``dma_wr_drop_split``.
   * - DR-49
     - With PRP1 off a 512-byte boundary, the host and buffer bursts of a
       Read chunk have different bounds, so a host burst holds bytes of a
       buffer burst that was read and of one that was skipped. Interface
       section 5.6 called a burst a buffer read followed by the host write
       of that data and did not cover this. When buffer burst 2 of a Read
       chunk gets SLVERR and the flag is then set, the tail host bursts are
       dropped, but section 5.6 said they were still issued with their
       strobes clear to the end of the chunk.
     - Low, specification mismatch
     - None needed in the RTL. Interface section 5.6 now gives the bounds of
       the buffer and host bursts of a Read chunk, issues a host burst only
       if the buffer burst of its first byte was started, with clear
       strobes for its bytes in buffer bursts that were not, and issues
       every host burst after a buffer error only while no error is
       recorded for the command.
     - Unit test ``dma_wr_drop_error`` (4 KiB chunks at dword offsets,
       buffer errors and flags in the same chunks): 4 chunks with both drop
       their tail host bursts, 77 with a buffer error alone issue all of
       them, 27 issued host bursts hold bytes of a skipped buffer burst, and
       no strobed byte lies in a buffer burst that was not read. Unit tests
       ``dma_wr_errors`` and ``dma_wr_drop``. Top-level test
       ``buf_read_error``.
   * - DR-50
     - The CQ attribute row lands in cycle L and the copy is written in
       L + 1. The plan made the CQ known with that write, so an S1 read of
       the copy in L + 1 could return the base or size of a deleted CQ. The
       doorbell hold conditions also left out a CQ not yet known, so a head
       doorbell of a CQ created again could be checked against the old size.
     - Low, specification mismatch
     - None needed in the RTL. The known flop of csh_cpl_attr is set by the
       copy write and seen from L + 2, and Create CQ, Delete CQ and an
       invalidate clear it. A post passes S1 only while it is set, and
       ``regs_cq_db_ready`` is low while a valid CQ is not known. A CQ also
       reads as fresh, with head and tail 0, until its first row write, so
       the verdict on a doorbell before the first post does not depend on
       the size. Architecture section 3.1.1 now states the timing and the
       doorbell hold.
     - Unit test ``cpl_attr_known`` (CQ 4 deleted and created again 40
       times at new bases with 16 or 4 slots): 20 doorbells and 3 posts meet
       cycle L + 1 and wait, doorbells are taken two or more cycles after
       the landing with the expected verdicts, and every CQ entry is written
       at the new base. With the known flop taken out of the post and
       doorbell conditions, assertion ``a_cq_row`` of csh_cpl_props fails in
       that test (run on a copy of the tree that was not kept).
   * - DR-51
     - The plan named neither csh_dma_ret nor csh_fetch_row in the unit
       table, the RAM owners or the channel table, so a review could not
       check whether the split added a register on the pick read, or
       whether the error arbiter could lose a capture when both movers
       report an error in one cycle.
     - Low, gap in the plan
     - None needed in the RTL. Architecture section 1 now lists both
       modules, what they hold and which paths to their parents are
       registered, the RAM table names the module of each RAM, and the
       channel table names the modules that channels leave from. A pick
       still addresses its pick row in the pick cycle. A mover error stays
       offered until the error arbiter grants it, and the capture register
       follows each grant by one cycle. New checker csh_dma_ret_chk
       (steering without a register, one error taken in every cycle in which
       one is offered, capture equal to the error taken).
     - csh_dma_ret_chk in every top-level test. Its cover points
       ``c_err_both`` and ``c_err_both_kept`` (both movers offer an error in
       one cycle, and both are captured) are hit in ``random_errors`` seed 8.
       csh_fetch_chk assertions on the row pipeline, unchanged.

Rows DR-52 and DR-53 record two weaknesses found in a review of the block
before release 1.0, after the rows above, DR-54 one found by the layout of
csh_cmd and DR-55 one found by a directed shutdown test.

.. list-table::
   :header-rows: 1
   :widths: 6 32 10 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-52
     - write_basic took 94,547 cycles on the netlist and 94,571 on the RTL,
       and the initial values of Verilator and the random draws of the
       testbench came from one seed, so the suite could not show whether
       the traffic at the ports depends on power-up state.
     - Medium, gap in verification
     - None needed in the RTL. The difference came from the testbench: the
       RAM models drew the read data of a write cycle from the sequence of
       the testbench models, and two models drew from ``$urandom`` in the
       same time steps in an order that changed between builds. Each model
       now has a stream of its own, and the RAM models a noise generator of
       their own (doc/coverage.rst, section 6).
     - ``make test-init``, part of ``make test``: read_one, write_basic,
       perf_rand_read and random_mixed give the same port log hash and
       cycle count with two initial-value seeds. ``make gl-test`` compares
       the port logs of the netlist with the RTL, and they are equal.
   * - DR-53
     - The csh_cpl layout missed hold at the fast corner by 0.2 ps on the
       inputs of ``qctx_rd_row`` that drove the write data of the CQ
       attribute RAM with no flop between.
     - Low, layout figure missed
     - The attribute write is registered in csh_cpl_attr before the RAM,
       and a CQ counts as known from the cycle after that write (DR-50).
     - ``make pnr PNR_UNITS=csh_cpl``: hold +0.8 ps at BC, every other
       figure met. Unit test ``cpl_attr_known`` and formal proofs
       cpl_records, cpl_cq and cpl_cover.
   * - DR-54
     - The csh_cmd layout misses hold at the fast corner by 0.4 ps on the
       input ``fetch_cmd_sqid``, which drives the write address of the SQ
       head RAM of the stamp table with no flop between. Routing is clean
       and setup is met at both corners.
     - Low, layout figure missed
     - The write to the SQ head RAM is registered in csh_cmd_stamp, as DR-53
       did for csh_cpl. A record read in the cycle of an acceptance of its SQ
       takes that slot, and one read in the cycle of the registered write
       takes the registered slot, so the stamps at the ports are unchanged.
     - ``make pnr PNR_UNITS=csh_cmd``: hold +6.8 ps at BC and every other
       figure met (README, Layout). Formal proof
       cmd_stamp, csh_cmd_chk assertion ``a_stamp_newest`` and cover points
       ``c_stamp_load_accept`` and ``c_stamp_load_write`` in the unit tests
       of dv/unit/cmd and every top-level test.
   * - DR-55
     - A normal shutdown completes while a fetched firmware-bound entry waits
       for room in a full mailbox: CSTS.SHST reads 10b with SHN_ACK written,
       although the entry has neither reached firmware nor completed
       (section 10.3 of doc/interface.rst).
     - High, a host that powers off on SHST can lose the command
     - csh_cmd counts every context it takes as held by the hardware path,
       a firmware-bound one until its mailbox handshake
       (``prp_mbox_valid`` with ``prp_mbox_ready``), and again from its
       firmware completion until its free.
     - Top-level tests ``shutdown_mailbox_full``, ``disable_mailbox_full``,
       ``abrupt_mailbox_full`` and ``delete_sq_mailbox_wait``. Unit test
       ``cmd_mbox_hold``, csh_cmd_chk assertion ``a_hw_busy_mbox_wait`` and
       the cmd_owner assertion ``a_hw_count``.

Rows DR-59 to DR-69 come from a review of the rules for stops, aborts and
deletions in doc/interface.rst, made with only the requirements, the plan and
that document, before release 1.0. What the block does in each case was then
read from the RTL. Rows DR-56 to DR-58 are kept for the review of the SGL
plan.

.. list-table::
   :header-rows: 1
   :widths: 6 32 10 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-59
     - During a normal shutdown firmware writes SHN_ACK, which is remembered,
       and then pops an entry, so a firmware-bound entry waiting for room
       enters the mailbox. The hardware path is idle, CSTS.SHST becomes 10b
       and firmware has never seen that entry. An acknowledge written while
       the entry is already in the mailbox, but before firmware read it, has
       the same effect.
     - High, a host that powers off on SHST can lose the command
     - csh_fw refuses SHN_ACK during a normal shutdown while the mailbox holds
       or is writing an entry, and csh_regs drops a remembered acknowledge
       when the mailbox takes an entry (``cmd_mbox_taken``). Both raise
       SHN_NORMAL again. Firmware pops every entry, and waits for its
       completions to be taken and its DMA requests to return, before it
       acknowledges (doc/interface.rst, sections 7 and 10.3).
     - Top-level test ``shutdown_mailbox_full`` (refused acknowledge, 10b
       only after a second one). Unit tests ``regs_shn_ack_dropped``,
       ``regs_shn_ack_same_cycle``, ``regs_shn_mbox_no_ack``,
       ``regs_shn_ack_kept``, ``regs_shn_abrupt_mbox``, ``fw_shn_ack_normal``
       and ``fw_shn_ack_other``, and the assertions ``a_mbox_drops_ack`` of
       csh_regs_chk and ``a_ack_refused`` of csh_fw_chk.
   * - DR-60
     - Firmware arms a slot for an 8-chunk Write, then disarms it before the
       next checkpoint. The back end applies the abort and ends the command
       with status 0 after 2 slots, which rule B8 allowed. The Write is not
       marked and completes with success, although 6 chunks never reached
       flash.
     - High, silent data loss
     - Rule B10: a back end ends a command with status 0 only after a slot
       for every chunk. csh_cmd completes a done with status 0 and a slot
       count other than the chunk count with Internal Error (0006h), unless
       an error was recorded earlier.
     - Top-level test ``be_done_short_success``.
   * - DR-61
     - A kind 2 abort kept by the back end for later descriptors hits new
       commands once 32,769 numbers have passed after a re-enable, because
       sequence numbers wrap. Kind 1 does the same to an SQ created again
       with the same QID.
     - High, a new command is ended by the back end
     - doc/interface.rst, section 6.3: descriptors arrive in increasing
       number order, and the back end stops applying an abort at the first
       descriptor numbered at or after it, after 10 descriptors, or at a
       later fence (abort of kind 3). csh_fw_abort opens a window of numbers
       with the first abort and requests a fence 8192 numbers later, and
       csh_be presents no new descriptor from the fence request until the
       fence's handshake. A slot abort is sent only within 16384 numbers of
       the next number.
     - Top-level test ``abort_seq_wrap`` (36,000 failing entries after a
       disable, then a Read that must complete with 0000h), with the
       reference model flagging any hit on a command fetched after its
       abort. Unit tests ``fw_fence`` and ``be_fence``, and the assertions
       ``a_fence_in_window``, ``a_fence_request``, ``a_kind0_young`` and
       ``a_slot_behind_fence`` of csh_fw_chk and ``a_no_descriptor_in_fence``
       of csh_be_chk.
   * - DR-62
     - A Write whose chunk 0 read failed with SLVERR is matched by an abort
       slot armed later. The slot marks it and reports ABORTED, while the CQ
       entry carries the earlier Data Transfer Error (0004h), so the slot and
       the CQ entry disagree. The text also listed chunk returns as
       checkpoints in one section and not in another.
     - Medium
     - A mark reports ABORTED only when its status becomes the first error,
       otherwise COMPLETED. Section 10.7 holds the one list of checkpoints
       and states when a slot and its CQ entry can disagree (expiry, DISARM).
     - Top-level test ``abort_slot_after_error``.
   * - DR-63
     - An entry taken by the command checks before a stop or a deletion
       waits at dispatch for mailbox room. The text did not say whether it is
       still sent after the mark, so two readings give different
       ``be_cmd`` and MBOX_COUNT after r.
     - Medium
     - doc/interface.rst, sections 5.4, 10.2 and 10.5: the mark is decided
       when the checks take the entry. An entry taken earlier is sent and
       marked at its later checkpoints, and the abort of kind 1 or 2 covers
       it at the back end.
     - Top-level tests ``disable_mailbox_full``, ``abrupt_mailbox_full`` and
       ``delete_sq_mailbox_wait``.
   * - DR-64
     - A CQ entry of a deleted SQ that claimed its slot is freed when its
       write enters the host write queue, so its AW can follow QOP_DONE,
       against the text that no host access of the SQ follows QOP_DONE.
     - Medium
     - Text of section 10.5: no SQ read or data transfer follows QOP_DONE,
       and a queued CQ entry and message can, ahead of every later write.
     - None beyond the reference model's order checks in every test.
   * - DR-65
     - The text said DELETE_SQ sets the deleting state at once, but gave no
       bound from the GO write, which verification needs for SQ reads, CQ
       slot claims and the kind 1 ``be_abort_seq``.
     - Medium
     - Section 10.5 gives the bound (third cycle after GO, ninth behind a
       queue creation of the enable sequence).
     - None. The bound was read from the RTL and not checked in simulation.
   * - DR-66
     - The abort queue to the back end had no stated depth or full
       behaviour, and no rule bounded the back end's acceptance of
       ``be_abort``.
     - Medium
     - Section 6.3 states the five places, the merging of held requests and
       that no APB write waits. Rule B11 makes the back end accept
       ``be_abort`` without waiting for its own transfers.
     - Top-level test ``be_abort_queue_full``.
   * - DR-67
     - One CC write that clears EN and sets SHN, and CC.EN cleared during the
       enable sequence, each had two readings with different SHST and events.
     - Medium
     - Section 10.2 states that the disable alone runs in both cases.
     - None. Read from the RTL and not tested.
   * - DR-68
     - A DELETE_SQ, a disable and a QOP_BASE write held on APB might wait on
       each other while firmware holds an AER.
     - None found
     - None needed. The hold of a queue-operation write ends at most 7 cycles
       after GO (section 4.1), and the disable's primitive starts only after
       the drain.
     - None.
   * - DR-69
     - Smaller gaps: no bound on the kind 2 ``be_abort_seq``, the returns
       held at a stop were stated for stops only, and a DMA return after r
       with 0008h read as if no data had moved.
     - Low
     - Sections 4.10, 5.6 and 10.7 give the exact rules.
     - None beyond the existing stop tests.

Rows DR-70 to DR-76 are faults of release 1.0 that were found by running
cases at the ports of ``csh_nvme`` against doc/interface.rst, after the
release was laid out. Each was mended in the RTL or the layout constraints,
and each has a test that fails without its mend.

.. list-table::
   :header-rows: 1
   :widths: 6 32 10 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-70
     - With ``rst_n`` held low and every input low, ``m_axi_host_rready`` and
       ``m_axi_buf_bready`` are high in every cycle, because the read mover
       drives them from a FIFO credit and an error flag that read as free in
       reset. The chunk and host-read readies of the mover have the same
       cause.
     - Medium, a port accepts a transfer in reset
     - csh_dma_rd gates every ready with a run flop that is set by the first
       clock edge after reset.
     - Top-level test ``reset_readies_low`` and the reset check of
       ``csh_tb_top`` on every valid and ready output in every test. Unit
       test ``dma_rd_reset_quiet`` and the assertions ``a_reset_quiet`` and
       ``a_release_ready`` of csh_dma_rd_chk.
   * - DR-71
     - A timed message of CQ 1 (TIME 2, THR 255) is answered while the CQ
       entries ahead of its token are still queued. A second entry of the CQ
       notified in that gap is counted again and arms the timer, so a second
       message follows about 250 cycles later with no new entry.
     - Low, an extra message
     - csh_irq_agg keeps a cover bit per CQ from the answer until every entry
       that entered the host write queue ahead of the token has been
       answered. Entries answered under the cover request no message and
       leave count and timer as if signalled.
     - Top-level test ``agg_timed_pending_entry`` (spacings 97 to 110
       cycles), unit test ``irq_timed_gap`` and the cover assertions of
       csh_irq_agg_chk.
   * - DR-72
     - Two Abort commands name one Read, and firmware arms slots 0 and 1
       for it. Only slot 0 reaches ABORTED. Slot 1 stays ARMED until it
       expires, so firmware has no outcome for the second Abort. A slot
       armed after another slot marked the command stayed ARMED the same way.
     - Medium, an Abort command is not completed
     - csh_cmd reports a mask of every matching slot at the command checks,
       at each mark and at the completion point, also for a command that a
       slot marked earlier, and csh_fw moves every slot in the mask.
     - Top-level test ``abort_two_slots`` (two slots, a mark at a checkpoint,
       four slots). Unit tests ``cmd_abort_groups`` and ``fw_abort_groups``,
       and the assertions ``a_abort_mask_every_match`` of csh_cmd_chk and
       ``a_report_moves_slot`` of csh_fw_chk. A slot armed after another
       slot's mark is reached only in the unit tests ``cmd_abort``,
       ``cmd_abort_groups`` and ``cmd_small``, whose model expects its
       report.
   * - DR-73
     - The mailbox holds an entry, the host writes CC with SHN = 01b, and
       firmware writes SHN_ACK 2 to 4 cycles later. csh_regs takes the
       acknowledge, while csh_fw refuses only once HWSTAT shows
       SHN_NORMAL, so CSTS.SHST becomes 10b with the entry unserved.
     - High, a host that powers off on SHST can lose the command
     - csh_regs gives csh_fw its own view of the normal shutdown, set in the
       cycle SHST becomes 01b, and takes an acknowledge only if it was
       written under that view. An acknowledge written earlier is ignored. A
       normal shutdown that drained without an acknowledge and is then
       disabled waits for the disable's drain before it takes one.
     - Top-level test ``shutdown_ack_early`` (acknowledge 1 to 6 cycles
       after the CC write). Unit tests ``fw_shn_ack_cc_window``,
       ``regs_shn_ack_cc_window`` and ``regs_shn_ack_cc_other``, and the
       assertions ``a_no_ack_with_entry`` of csh_fw_chk and
       ``a_ack_taken_under_view`` of csh_regs_chk.
   * - DR-74
     - A host-to-buffer firmware DMA request with BYTES of 17 stops on the
       checker assertion ``a_chunk_dword``, and without the checkers writes
       buffer bytes 17 to 19 as well.
     - Medium, buffer bytes outside the request are written
     - csh_dma_rd carries the byte index of the last buffer byte through its
       request and tag row and strobes the final beat by bytes. Host reads
       still fetch whole beats.
     - Top-level test ``fw_dma_odd_bytes`` (BYTES 1, 6, 17, 499, 4095 and a
       multiple of four, PRP1 at offset 0 and at a dword offset). Unit tests
       ``dma_rd_fw_bytes`` and ``dma_rd_fw_random``.
   * - DR-75
     - The false path from ``rst_n`` to every asynchronous reset pin was in
       the SDC of every layout stage, so recovery and removal of the reset
       flops were timed at no stage.
     - Medium, reset release untimed
     - syn/reset_release.tcl removes the exception before clock tree
       synthesis, so 4_cts.sdc and every later SDC time recovery and removal
       at both corners. syn/pnr_timing.tcl prints the worst of each per
       corner and ``make pnr-report`` fails when one is missing or negative.
     - ``make pnr`` of each unit (README, Layout).
   * - DR-76
     - A slot request could hold a requested fence back without bound, and
       with it every new descriptor, when firmware kept disarming and arming
       slots while the abort channel was slow.
     - Medium, the command path stalls
     - A requested fence enters the abort queue ahead of slot requests and
       waits only for held requests of kinds 2 and 1. A slot request behind
       it opens the next window.
     - Unit test ``fw_fence`` and the assertion ``a_slot_behind_fence`` of
       csh_fw_chk.

Rows DR-77 to DR-80 come from a review of the abort fence (doc/interface.rst,
section 6.3), made with only the requirements and the interface
specification and architecture. DR-76 above also came from it.

.. list-table::
   :header-rows: 1
   :widths: 6 32 10 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-77
     - The text opened a window only for a request held while the abort
       queue was full. A kind 2 that enters an empty queue at once would
       open none, and the wrap of DR-61 would stay.
     - High as written
     - Section 6.3 states that every request is held first and enters at the
       earliest in the next cycle, which the RTL does, so every request of
       kinds 0 to 2 opens a window.
     - Top-level test ``abort_seq_wrap``, in which the kind 2 of the disable
       enters an empty queue.
   * - DR-78
     - During the hold of a fence, descriptors numbered before the fence
       request are held as well, and once the fence has passed, the aborts
       it ended no longer reach them at the back end.
     - Low, slower drain only
     - None. The block marks such commands itself at their next checkpoint
       (section 10.7), so their status is right, and a deletion or a disable
       only drains more slowly.
     - None.
   * - DR-79
     - The fence request and window are internal, so a checker at the ports
       cannot see where fences must fall.
     - Low
     - Section 6.3 gives the port form, that no ``be_cmd_valid`` rises while
       a fence is presented, and leaves the placement of fences otherwise
       free.
     - The reference model flags any hit on a command fetched after its
       abort, in every test.
   * - DR-80
     - Readings left open: whether a descriptor in the cycle of the fence
       handshake is still subject to earlier aborts, whether the 10
       descriptors count only those an abort can match, and whether the
       fence distance is an equality.
     - Low
     - Section 6.3 states each: such a descriptor is still subject, every
       descriptor counts, and the fence is requested once the next number is
       8192 or more past the reference.
     - None beyond the back-end model, which follows these readings.

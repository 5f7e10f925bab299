==========================
Nootka-MC Design Review
==========================

1 Scope
=======

The architecture was read against the requirements before design work, by
readers who had no part in writing it. Each finding below is a case that fails
on the plan as first written, with the fix now in the architecture and the
specification (doc/interface.rst), and the test or run that covers it. A row
whose test does not exist yet says so.

2 Findings
==========

The findings of the first reading are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 27 30

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-01
     - High
     - A narrow store followed by a load of the same word reads the RAM before
       the merge is written back. A narrow store followed by a whole-word
       store lets the older merge overwrite the newer word, and an AMO or SC
       followed by another hart's store loses that store.
     - No grant to a word while an older read-modify-write of it is between
       grant and write back, with no forwarding path (interface Section 14).
     - Bank pipeline model with the hold rule and four weakened copies that
       each give a counterexample (make model, Section 19.3 of the
       specification); phases "read-modify-write hazards" and "model
       counterexamples" of make test-smem. The top-level program smem_rmw
       (stack stores and loads to one word) runs on the model and on the
       cluster and passes (make test-top).
   * - DR-02
     - High
     - A slow DRAM load of a5 followed by a fast write of a5 is overwritten by
       the late load data. vmv.x.s and vcpop.m returning through the load path
       have the same hazard.
     - An instruction whose destination is pending stalls in ID.
     - Test 5 of t_mem in make test-core (a DRAM load of a5 followed by li and
       a local load of a5). The program load_waw runs on the model, against
       QEMU and on the cluster and passes (make test-top).
   * - DR-03
     - High
     - Harts could not read mtime and could not write another hart's msip, so
       a timer handler livelocks and an IPI never arrives.
     - Every hart reads mtime; a hart writes the msip of every hart of its
       partition (interface Section 5.2).
     - make test-part: a timer set from mtime by its own hart, and software
       interrupts inside and across partitions. The programs timer_irq, ipi
       and ipi_partition run on the model and on the cluster and pass (make
       test-top).
   * - DR-04
     - High
     - A masked or tail-undisturbed write at SEW 16 into a register last
       written at EEW 32 leaves its undisturbed elements in the EEW 32 layout,
       which are then read as EEW 16.
     - A partial write of a register recorded at another EEW is preceded by a
       reshuffle.
     - The programs vec_mask_sew (mask written by vmv.s.x) and
       vec_mask_sew_cmp (mask written by a compare) run on the model and on
       the cluster and pass (make test-top).
   * - DR-05
     - High
     - Chaining by group index lets vslidedown.vi after a two-group vle16 read
       element 16 before the load has written it; widening pairs and
       reductions mismatch the same way.
     - Chaining progress is tracked in elements, and a consumer waits for every
       source element it reads.
     - The programs vec_chain_remote (slide-down and reduction behind a remote
       load) and vec_chain_widen (widening multiply-accumulate, reductions
       and slide-down, each chained behind a remote load) run on the model and
       on the cluster and pass (make test-top).
   * - DR-06
     - High
     - A scalar load passes an older vector load of the same bytes and sees an
       older value than the vector load.
     - A scalar load waits for an older vector load unless its bytes lie
       outside the load's range; indexed loads are always waited for
       (interface Section 10.4).
     - The program vec_load_order runs on the model and on the cluster and
       passes (make test-top). The core side of the rule is checked in
       make test-core (t_vec).
   * - DR-07
     - High
     - A partition commit lands inside a vector store that already passed its
       check, or a posted scalar store, because quiescence ignored nk_vlsu and
       the core's stores.
     - Hold at instruction issue; quiescence covers the core's loads and
       stores and every vector memory instruction whose check has begun
       (interface Section 11.4).
     - make test-part checks the hold, held and copy sequence. The programs
       below run on the model and on the cluster (make test-top) and pass.
       commit_traffic commits changes that keep every access permitted.
       commit_window and part_commit_stores commit a table that takes a
       region away while regulated vector stores and posted remote stores to
       it are in flight. In part_commit_stores every store and AMO issued
       before the commit lands exactly once, remote loads of the region
       return data up to some point and fault from there on, every later
       store to the region faults, and a partition that is not involved
       keeps its worst remote and DRAM read latency during the commit within
       twice its worst before it (1.03 times, make svc). part_commit_posted
       commits inside a stream of regulated posted stores: the stores before
       the commit are written and the rest fault.
   * - DR-08
     - High
     - A test clock step on the only clock stepped the whole cluster and the
       AXI port beyond timing sign-off.
     - A separate clk_test_i for the lane under test through a glitch-free
       selector; clk_i never changes.
     - make test-lhm, phase fast_step_fail: the clock-step handshake with
       acknowledges of up to 26 cycles, tests armed only after the
       acknowledge (checker tst_arm_settled). make lhm-equiv, part of make
       test, runs the listed programs with the monitor at its most
       aggressive setting against the model, and make lhm-equiv-all, in the
       release run, every program (Nootka-MC Verification, Section 4).
   * - DR-09
     - High
     - A pattern injected in a cycle with no new operation lands on the second
       pass of a multi-pass SEW 64 multiply; a saturating pattern sets vxsat.
     - A test starts only when the lane holds no operation or pass and has been
       idle for a set time; test results never reach vxsat.
     - make lhm-equiv runs vec_arith (vmul at SEW 64 among others) and
       vec_fixed (saturating arithmetic, vxsat read back) with every lane
       due every cycle, against the model. Both passed in the last full
       run (Nootka-MC Verification, Section 4).
   * - DR-10
     - Medium
     - A test could take a busy issue cycle after a bound.
     - Removed; a test never takes a cycle from a waiting operation.
     - make lhm-fir measures the FIR rate lost with the monitor at its
       shortest interval: 4.53% against the target of at most 1%, a known
       issue.
   * - DR-11
     - Medium
     - Reset returned a known worn lane to service, and a fenced lane stayed in
       the schedule and raised a false spare-exhausted interrupt.
     - Lane map and fenced set writable through the configuration port; fenced
       lanes leave the schedule (interface Section 13.9).
     - make test-lhm, phases confirmed_fail, reset_mid_test and
       restore_after_reset: a lane is fenced, the monitor is reset, LANE_CFG
       is written back, and the lane is never tested again. Not yet written:
       a vector program after the restore, on the cluster.
   * - DR-12
     - High
     - With equal weights at one home tile, the home partition reached the
       banks unregulated at 32 bytes per cycle and took about 71%.
     - A tile-port regulator for the home partition; regulators carry the
       shares (interface Sections 8.6 and 9.4).
     - make svc, bank scenario (svc_share_bank): the home partition through
       its tile-port regulator and three remote partitions share tile 5's
       banks within 0.9% of the programmed ratio in every window from the
       third to the tenth, against the 5% target (Nootka-MC Verification,
       Section 5).
   * - DR-13
     - High
     - Regulators charged payload bytes while the link costs flits, so a
       partition of byte stores used 64 times its charge.
     - Tokens are flits at the NI and bank words at the tile port.
     - make svc, byte store scenario (svc_share_bytes): a partition of byte
       stores and one of 64-byte block reads at one home get 0.500 and 0.500
       of the flits, counted in flits (target 5%).
   * - DR-14
     - High
     - A misaligned vle16 took n + 1 cycles for n groups and back-to-back
       vector memory instructions left an idle cycle, so FIR reached about 78%.
     - Five banks in the first cycle of a misaligned access; the next check
       overlaps the current access.
     - make fir, the FIR kernel on 16 tiles: 210.3 MACs per cycle (82.2%),
       target 80%.
   * - DR-15
     - High
     - Aggressors could hold all 64 AXI IDs, so a victim's DRAM read waited
       about 128 cycles.
     - Per-partition AXI ID quotas (interface Section 12).
     - Scenario id_exhaustion of make test-axi (all 64 IDs in use, responses
       out of order) and the quota scenario (each quota reached, never
       exceeded). At the top level, part_axi_ids (make test-top) runs
       sixteen harts under quotas 4, 12, 20 and 28 against a DRAM slave that
       answers after 400 to 900 cycles in random order, fails unless all 64
       IDs were in use at once, and checks every byte read back. It passes
       on the model and fails on the cluster, where at most 56 bursts are
       outstanding at once (a known issue). part_axi_ids_even, with quotas of
       16, reaches all 64 on the cluster and passes. The victim latency to
       DRAM is measured by make svc (svc_latency_dram).
   * - DR-16
     - Medium
     - VC allocation then switch allocation in series takes about 3.1 ns.
     - Parallel VC and switch allocation with speculative switch allocation.
     - Built (make test-rtr checks the three-cycle hop); the timing of the
       router has not been measured.

3 Second reading
================

A second reading of the plan and the requirements gave the cases in the
following table. Each held for the plan as written.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 27 30

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-17
     - High
     - The unused spare of a tile fails its own test and is fenced. A later
       confirmed fail of an active lane copies that lane to the bad spare and
       reports a successful repair.
     - A confirmed fail of an unused spare marks it unusable and sets
       SPARE_BAD without a copy; later fails in the tile set EXHAUSTED; map
       writes cannot select a fenced or unusable slot (interface Section 13.9).
     - make test-lhm, phases spare_bad_exhausted and lane_map_writes: a worn
       unused spare becomes UNUSABLE with SPARE_BAD and no copy, a later
       confirmed fail in its tile sets WORN and EXHAUSTED with no map
       request, and writes naming a fenced or unusable slot are refused. On
       the cluster, scenario spare_bad of make lhm-top wears spare 3.4 and
       then lane 3.0: SPARE_BAD, then EXHAUSTED, no map change, and hart 3's
       vector results equal to the model's.
   * - DR-18
     - High
     - vnsrl.wi v4, v4, 0 with v4 recorded at EEW 32, SEW 16 and tail
       undisturbed needs v4 read in the EEW 32 layout and written in the EEW 16
       layout at once.
     - A deferred reshuffle, allocated on the cross-lane port just before the
       instruction and linked to it rather than ordered by age, converts the
       overlapping register one word at a time, each word after the last
       micro-operation that reads it in the old layout and before the first
       that writes it or reads it in the new one (interface Section 10.8).
       The same link brings the vs1 of vwredsum inside its vs2 group back to
       SEW after the seed step, converts the source group of a widening or
       extension onto the top of its destination, the register of a mask
       result onto its own source, and the vd of vwredsum inside its vs2
       group. Two scratch words per lane slice take the one word that a
       single micro-operation reads and writes in two layouts (the last
       word of such a widening, the first mask word), and the v0 data of a
       masked instruction that also reads v0 as data.
     - vec_narrow_overlap (this case, a masked vnsrl at SEW 32 and a vnclip
       onto its own source), vec_overlap_layout, vec_mask_data,
       vec_overlap_widen, vec_overlap_ext, vec_overlap_mask,
       vec_overlap_wredsum, vec_overlap_v0data and vec_overlap_narrow (each
       case at every SEW and LMUL where it is legal) and vec_overlap_sweep
       (the same overlaps with tail and masked-off elements and vstart above
       0) run on the model and on the cluster (make test-top) and pass.
       vec_overlap_sweep leaves 739 DRAM differences on the RTL without the
       scratch words.
   * - DR-19
     - High
     - A vector store whose check passed under the old table waits in the queue
       while a commit drains, then starts under the new table after it has
       retired, so its stores are blocked with no way to trap.
     - The hold stops new checks only: nk_vseq withholds a vector memory
       instruction from its check while the hold is high, and the tile
       reports held only when every vector memory instruction whose check has
       begun has completed, queued ones included (interface Sections 10.9 and
       11.4).
     - The program dr_commit_vector (make test-top) issues sixteen 256-byte
       vector stores in a row from a regulated hart, alternating between a
       region that stays open and one whose window three commits close, open
       and close again at different points of the stream. A store checked
       before a commit lands in full, one checked after it traps with
       vstart 0 where the region is closed, and within a round no store to
       the region behaves as before the switch once one has behaved as after
       it. The third commit holds the tile while checked stores are queued
       and later ones wait at WB, and the run fails unless that round has
       stores to the region of both kinds. It runs on the model and on the
       cluster and passes.
   * - DR-20
     - High
     - After a commit moves a tile to another partition, the hart keeps
       executing the old partition's code from its instruction cache, and a
       refill issued after the tile looked idle passes the old check.
     - Refills are held and counted in the quiesce condition, and the
       instruction caches of involved tiles are invalidated before release
       (interface Section 11.4).
     - The program commit_window runs on the model and on the cluster and
       passes (make test-top): a commit takes execute permission away from
       code that two harts ran and still hold in their instruction caches,
       and a later call of it takes an instruction access fault. The bound
       check a_inv_refetch (make test-core, hold and backpressure runs)
       fails when more instructions retire between an invalidate and the
       next refill than interface Section 11.4 allows. The program
       dr_commit_fetch (make test-top) commits while three harts run loops
       from the pages that lose execute permission: an ALU loop, a loop with
       a local load and a loop that refills from another tile after every
       FENCE.I. Each loop stops with an instruction access fault inside it
       and faults again at its entry. On the cluster the loops with the load
       and with the refills match the model. The ALU loop retires the
       instruction that was at WB during the icache_inv pulse, which Section
       11.4 allows, and the model takes the new table only after that
       cycle's retirements, so all three loops match and the program passes
       on the cluster.
   * - DR-21
     - High
     - The safety partition's harts take the lane health interrupt but cannot
       read its cause or clear it, and cannot move the history read pointer.
     - SAFE_CAUSE, SAFE_CLEAR, HIST_RDPTR and HIST_WRPTR in the cluster control
       region, open to the safety partition's harts only (interface Section 5).
     - The program safe_regs runs on the model and on the cluster and passes
       (make test-top): a hart of the safety partition (moved to partition 1)
       reads SAFE_CAUSE and HIST_WRPTR, writes SAFE_CLEAR and HIST_RDPTR and
       takes the error log's external interrupt; a hart of another partition
       reads zero, changes nothing and gets no external interrupt; wrong
       sizes and read-only or write-only directions are refused; the error
       log count and its oldest entry are read back at the end. On the
       cluster, scenario fence_kernel of make lhm-top takes the FENCED
       interrupt in a hart of the safety partition, reads SAFE_CAUSE and
       clears it through SAFE_CLEAR, and hist_ring moves HIST_RDPTR over a
       wrapping ring.

4 Amendments
============

The amendments to the plan were read once more in the same way. The cases
in the following table held for the plan before its amendment.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 27 30

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-22
     - High
     - A scalar load compared with a vector range by its address only:
       vse8.v writing bytes 3 to 6 of a word, then ld of the word at byte 0,
       does not wait and returns the old bytes.
     - The load's whole span, from its address to its address plus its size
       less one, is compared with the ranges of the pending vector loads and
       stores (interface Section 10.4). A unit-stride range that would wrap
       in its 40 bits counts as the whole space.
     - Programs vec_scalar_range and vec_scalar_word in make test-top: word,
       half-word and byte loads inside, straddling each end of and just
       outside the range of a pending unit-stride store (local, remote and
       DRAM, and two remote tiles) and of strided stores with strides of -12
       and -7, compared with the model. nk_tile_order_chk asserts the rule
       in every cluster run.
   * - DR-23
     - High
     - Reads of one DRAM block passing each other starve a write: a
       partition polling block B keeps a read of B outstanding, and the
       safety hart's store to B is held forever, with its FENCE and any
       commit behind it.
     - Reads of one block may be in flight together, a request is held by a
       burst of its block only where one of the two is a write, and a read
       also waits for every write to its block that was queued before it
       (interface Sections 12 and 12.2). The write's wait is bounded in
       interface Section 12.3.
     - Scenario read_stream of make test-axi: partitions 0 to 2 read one
       block continuously while partition 3 writes it eight times. Up to 47
       reads of the block are in flight together, every write is answered
       within the bound of interface Section 12.3 (worst 134 cycles against
       240), and the written bytes match the reference. The checker
       block_hold (dv/sva/axi) fails a burst issued while a conflicting burst
       of its block is in flight.
   * - DR-24
     - High
     - FENCE did not order vector accesses: vse32 of data D to a remote
       tile, fence w,w, then vse8 of flag F to the local tile lets another
       hart see F before D.
     - FENCE, LR, SC and AMOs wait until every older vector memory
       instruction has completed with its stores acknowledged (interface
       Section 10.4).
     - Program fence_vector_flag in make test-top: two harts pass vector
       data behind a FENCE and a vector or scalar flag across tiles, and the
       reader checks that it never sees the flag before the data.
       vec_ord_flag and vec_ord_fence_ports do the same with data in DRAM
       and over the ends of tiles, the second with data on every path of
       the vector unit behind a slow NI bucket of the writer (Nootka-MC
       Verification, Sections 2.7 and 2.8).
   * - DR-25
     - High
     - The untested-lane report raised an interrupt during ordinary busy
       work (the FIR at the shortest interval), so mip and the retire stream
       differed with the monitor on and off.
     - A status bit and a history entry once per lane until cleared, and an
       interrupt with its own enable, off after reset (interface Section 13).
       The interrupt is IRQ_STATUS bit UNTESTED, routed like the other
       monitor sources to the safety partition's harts and irq_o (interface
       Sections 4.4 and 13.4).
     - Scenarios untested (no interrupt with UT_IE clear) and untested_irq
       (the interrupt at the safety hart and on irq_o, cleared through
       SAFE_CLEAR) of make lhm-top; the untested_report phase of make
       test-lhm, which counts the UNTESTED pulses against its model; the
       UNTESTED source of make test-part with both enables and both clears;
       make lhm-equiv with the enable left off.
   * - DR-26
     - Medium
     - The CI split moved coverage and the vector planted faults out of CI,
       against the requirements' CI contents and their half-hour aim.
     - CI runs every planted fault, the formal proofs marked for CI and the
       monitor-equivalence subset; the release run adds only reruns, the
       longest proofs and the target measurements (README, Build and test).
     - bash .ci/run on a clean clone, its time in the README. Line and branch
       coverage is not yet part of CI (README, Known issues).

5 Regulator settings and vector overlaps
========================================

The amendments that legalize the regulator settings of a commit, release a
slide's source words with their last reader, convert overlapping vector
operands, and extend the lane test with a position word, reductions and
seeded operands were read once more by readers who saw only the requirements
and the amended specification. The findings are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 27 30

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-27
     - Medium
     - The commit section gave 2,000 cycles as the bound of a commit. A
       strided DRAM load of 512 elements under AXI_QUOTA 1 holds the
       involved tile until all 512 reads are answered, one round trip each,
       and four loads under the least mesh rate wait 512 cycles each for
       their tokens.
     - The wait is stated in terms of the outstanding work, its token costs
       and the quota, and the 2,000-cycle figure is kept for scalar DRAM
       traffic with disabled buckets (interface Section 11.4).
     - Program part_quota_zero (scalar case) and program
       part_commit_strided (a 512-element strided DRAM load, checked against
       the bound 512 x (60 + 16) + 2,000 cycles), both passing on the
       cluster (make test-top).
   * - DR-28
     - Low
     - Quotas written as 64, 0, 0, 0 add up to 64 but are stored as 64, 1,
       1, 1, so the safety partition's last three IDs can be held by the
       other partitions.
     - The sum rule counts the stored values, each at least 1 (interface
       Section 4.3).
     - make test-part reads back 1 after a write of 0. Program
       part_axi_ids_61 runs the ID exhaustion test with 61, 1, 1, 1 and
       fails: at most 21 bursts are outstanding, because a hart keeps at
       most four element reads outstanding (interface Section 8.4), so the
       quota of 61 is never reached (README, Known issues).
   * - DR-29
     - High
     - An indexed load whose destination group overlaps its index group at
       another element width, as RVV 1.0 allows (vluxei8.v v8, (a0), v15 at
       e64 m8), needs the shared register in the index layout for the reads
       and in the destination layout for its undisturbed bytes, and after a
       fault in mid-instruction in both at once.
     - A shared register keeps the index layout as its record, and nk_vlsu
       writes the loaded elements into it in that layout, so the unread
       indices and the undisturbed bytes never move (interface Sections
       10.8 and 10.9). A masked indexed access whose index group includes
       v0, which RVV 1.0 reserves, is listed as not converted.
     - Programs vec_overlap_index (vluxei8, vluxei16 and vluxei32 at e64 m8
       with the index in the top of vd, vluxei64 with vd on the base of the
       index group at e8 to e32, with tail, masked-off and prestart
       elements) and vec_overlap_index_fault (a fault inside the shared
       register and a restart from vstart, three cases), make test-top
       with the model and QEMU.
   * - DR-30
     - Medium
     - Every condition of the linked conversion table depends on the count
       of completed micro-operations, so words that vl or vstart leave out
       (vwadd.vv v2, v3, v6 at e16 m1 and vl 20, vzext.vf8 v8, v15 at e64
       m8 and vl 60, vmseq.vv v8, v8, v12 at e8 m2 and vl 20, vnsrl.wi v4,
       v4, 0 at e16 m2 and vl 10, vwredsum with vd in vs2 at vl 0) were
       never converted as written, and the link never closed.
     - The reshuffle converts every word not yet converted once the last
       micro-operation of its instruction is done, or at once when none
       issues. An instruction that issues none records its destination
       layout like any other, and only an instruction needing a link waits
       for the open one (interface Section 10.8).
     - Program vec_overlap_linkend (each case with a short vl, vl 0 and
       vstart equal to vl, then a younger reader) and vec_overlap_v0empty
       (v0 read as data with no element written), make test-top.
       Assertion a_link_closes of nk_vseq_link_chk bounds the close of a
       link after its instruction when nothing else is in flight.
   * - DR-31
     - Low
     - f of the conversion table was defined once as the first element
       group, while the MAC row needs source groups and the ALU rows
       destination groups. Read one way, vwmul.vv v8, v12, v20 at e32 m4
       and vstart 16 converts words that the MAC still reads; read the
       other, vzext.vf4 v8, v14 at e64 m8 and vstart 32 deadlocks.
     - f counts groups in the unit of the port's micro-operations:
       destination groups on the ALU, source groups on the MAC and for a
       mask result, with both examples given (interface Section 10.8).
     - Program vec_overlap_vstart (vwmul, vwmulu and vwmulsu on the MAC,
       vwadd, vzext and vsext vf2 to vf8, vmseq and vnsrl on the ALU, each
       with vstart above 0), make test-top. Assertions a_link_readers_done
       and a_link_no_late_reader of nk_vseq_link_chk check that no word is
       rewritten before its last linked reader is done.
   * - DR-32
     - Low
     - The position word of a lane test keeps its mask index below 128 less
       the word's element count, so the top v0 window at SEW 8 (mask index
       120) and the second word of a mask logical operation (64) are never
       tested, although functional micro-operations use them.
     - The mask index may reach 128 less the element count (interface
       Section 13.3). The image generator and the lane testbench draw it
       from the whole range, and the image always holds a pattern at the
       last v0 window of a register and one at the second word of a mask
       logical operation.
     - lane_lhm_image of make test-lane, which fails on an image without
       both windows (the image before the fix had no pattern at the last v0
       window), and lane_lhm_position, which runs every kind of element
       width at those mask indices. The lane computed these windows right
       before the fix as well.
   * - DR-33
     - Low
     - The element width at which a position word's enables, body range and
       mask index count is not given for widening reductions, narrowing and
       mask logical operations, so a model written from the specification
       cannot compute their expected results.
     - A table gives the width for every kind of operation: twice SEW for
       widening add and subtract, narrowing and widening reductions, one
       bit for mask logical operations, which are always unmasked, and SEW
       otherwise (interface Section 13.3).
     - lane_lhm_position of make test-lane forms its position words from
       that table. It passed before the text was added, because the lane
       model already counted at these widths, so no test failed on the
       finding itself.
   * - DR-34
     - Low
     - A pattern can name an operation, element width and part that nk_vseq
       never issues (vwredsum at SEW 64, a part above 1 of a widening
       reduction). Its expected result is defined only by the lane model,
       and the image check accepts it.
     - A table lists the combinations that nk_vseq issues, and the image
       check refuses every other one, divides included, with MISMATCH and
       REFUSED in REPO_STATUS (interface Section 13.3). The generator
       draws only those combinations and fails on any other.
     - repository_refusal of make test-lhm, which fails on the image check
       before the fix, and lane_lhm_image of make test-lane, which fails on
       the image before the fix (six vmulh and vsmul patterns at SEW 64).

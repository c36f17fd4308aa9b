Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below came with a failing case, and
the plan was fixed before the RTL was written. A second review of the plan
added the S rows. The plan for double-slot entries was reviewed in turn by one
reviewer who had the requirements and the whole plan, and added rows R14 to
R17. The plan for atomic batches by table swap was reviewed in the same way
and added rows R18 to R20. The repair that holds every slot whose
INVALIDATE failed every retry, with stray slots outside every region, was
reviewed in the same way and added rows R21 to R26. The repairs that make a
kept slot no rule in ACL bands and in searches, keep the start-up sweep's
failed slots and read a command's region enable again after its entry were
reviewed in the same way and added rows R27 to R36. R37 is a fault that a
test at the top level found after those repairs. The last column names the
test or run that covers the case, and says so plainly where none exists yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - MODIFY-ACTION written at entry is read by searches issued during the
       previous command, because the action bank is read L+2 cycles after
       issue.
     - high
     - The action write waits until every search issued before the command
       entered execution has read its action.
     - ``test_modify_action_own_searches`` in ``test_commands``, and the
       update engine checker's assertion that the action write comes at least
       ``DEVICE_LATENCY_MAX + 6`` cycles after the command was taken.
   * - R2
     - Scrub reads a freshly written slot before the shadow commit and
       "repairs" a live rule away.
     - high
     - The update engine publishes its busy slot from its first op to commit.
       Scrub drops overlapping comparisons, and a repair re-reads first.
     - ``test_scrub_no_false_repair`` in ``test_scrub``.
   * - R3
     - A scrub ECC write-back undoes a newer write of the same word.
     - high
     - Write-back is a locked read, correct and write, or is dropped when the
       word was written since the read.
     - ``test_ecc_writeback_against_host_write`` in ``test_scrub`` spreads
       MODIFY_ACTION commands over the walk and checks that the newer action
       survives, but cannot aim a command at the walk's read-to-write window.
       The walk cases of the shadow, trie and free map unit testbenches force
       the race in both orders, a write taken first and a walk taken first.
   * - R4
     - Power-up RAM contents decode as ECC errors and degrade every region.
     - high
     - The start-up sweep writes a zero codeword into every protected word.
     - ``test_lookup_random_init``: start from random register and RAM
       contents, no ECC error or degraded region afterwards.
   * - R5
     - A single ring index rule refuses the consumer write that empties the
       completion ring, and the block deadlocks.
     - high
     - Separate rules for the command producer and the completion consumer
       index.
     - ``test_ring_index_rules`` in ``test_commands``, and the register file's
       unit testbench with random index writes at 16, 32 and 4,096 entries.
   * - R6
     - A device write with a parity error may or may not have taken effect.
     - high
     - Nothing is committed on an uncertain outcome. INVALIDATE is reissued,
       the committing write is read back.
     - ``test_device_errors`` (errors and dropped responses on each write of
       an insert, INVALIDATE retries),
       ``test_region_degraded_refuses_commands`` and
       ``test_fail_closed_after_invalidate_failures``, the update engine's
       unit testbench, ``test_move_device_errors`` in ``test_moves`` (each
       write of a move, and a source INVALIDATE that fails four times), and
       ``test_flush_failing_invalidate`` in ``test_flush``.
   * - R7
     - AXI bursts in flight at reset finish after it and look like new ring
       entries.
     - high
     - The AXI side shares the reset. Quiesce and an idle status let software
       reset the block alone.
     - ``test_reset_under_traffic`` and ``test_stale_responses_after_reset``
       in ``test_lookup``: host memory reset alongside, and an access in the
       first cycle after the reset.
   * - R8
     - A region is disabled and moved while its command waits past the syntax
       check, and the rule lands in another region.
     - high
     - The execute stage re-reads the region registers, and a disable is
       refused while the region counts used slots or a command for it
       executes.
     - ``test_region_disable_with_queued_commands`` in ``test_commands``.
   * - R9
     - During a scrub repair a search for a deny rule falls through to a
       permit rule.
     - high
     - The region's fail-closed override is set for the repair window.
     - ``test_scrub_live_repair_fails_closed`` in ``test_scrub``.
   * - R10
     - The insert budget left out the scrub share and the response waits, so
       insert bursts miss 250,000 per second.
     - high
     - WRITE_MASK_VALID waits for WRITE_DATA's clean response, scrub uses a
       credit, and the device latency is at most 12.
     - ``test_update_rate_full_table`` in ``test_update_rate``, which runs the
       mix and the insert burst with the scrub off and on, on identical fills,
       and an overload run with the scrub on.
   * - R11
     - A 129-entry chain buffer overflows on ACL inserts that move one rule per
       band.
     - medium
     - The move list holds 256 entries, and a route key width is at most 128.
     - ``test_ipv6_chain_129`` and ``test_acl_255_bands`` in
       ``test_moves``, the /0 to /32 shift of
       ``test_chain_shift_down_ipv4`` in the same module, and
       ``test_root_chain_shift_searched`` in ``test_move_cycles``.
   * - R12
     - Full-size target tests do not fit CI, and formal proofs at a 16-cycle
       period are too deep.
     - medium
     - A fast device model with per-table valid lists, SystemVerilog-side
       lookup traffic, and parameters for a small formal build.
     - The TCAM device model's unit testbench and the full-rate lookup tests.
       ``make formal`` runs the proofs of the free map, the arbiter and the
       update engine at 16 slots and a device latency of 2. The arbiter's
       proofs also run at the shipped slot period of 16, and its order proof
       at the shipped configuration for every latency from 2 to 12. Formal
       proofs gives each run's method and depth.
   * - R13
     - The ECC walk covered only two of five RAMs, so a second upset in the
       others became uncorrectable.
     - medium
     - The walk covers every protected RAM.
     - ``test_ecc_walk_writes_back`` in ``test_scrub``, and the walk cases
       of the shadow (shadow entries, handle map, action bank), trie and free
       map (band table) unit testbenches, which write back a single-bit error
       and report a double-bit error.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - DELETE with table 1 names a handle whose rule is in route region 0. No
       rejection applied, so the bookkeeping of one region or the checks of the
       other went wrong.
     - high
     - DELETE, MODIFY_ACTION and READ are refused with HANDLE_REGION when the
       handle's slot lies outside the descriptor's region.
     - ``test_handle_region`` in ``test_commands``.
   * - S2
     - The device latency was needed by the start-up sweep before software
       could set it, and a later change made two results land in one cycle.
     - high
     - The device sweep waits for CTRL.START, and DEVICE_LATENCY is refused
       after START.
     - ``test_device_latency_after_start`` in ``test_commands``. The lookup
       tests run at latencies other than the reset value.
   * - S3
     - An array parity fault made every INVALIDATE of the slot fail, so a
       repair degraded the region, and a flipped parity bit alone was never
       repaired.
     - high
     - The device reports array parity only on SEARCH and READ. The scrub
       treats a READ parity error as a mismatch.
     - The TCAM device model's unit testbench, and
       ``test_array_parity_on_hit`` in ``test_lookup``, and
       ``test_scrub_parity_bit_alone`` in ``test_scrub`` for the scrub part.
   * - S4
     - A WRITE_MASK_VALID with a flipped bus bit widened a live rule for L
       cycles, or wrote another slot through a flipped index bit.
     - high
     - The device discards a command with bad command parity and changes
       nothing.
     - The TCAM device model's unit testbench (a command with bad parity
       changes nothing).
   * - S5
     - FLUSH_REGION trusted the free map and left a valid slot behind from a
       move whose source INVALIDATE failed.
     - high
     - FLUSH_REGION invalidates every slot of the region's range and clears
       the degraded state only when every slot was invalidated cleanly within
       its four attempts.
     - ``test_flush_degraded_by_move_source`` in ``test_flush``. The same
       case ends ``test_move_device_errors`` in ``test_moves``.
   * - S6
     - An uncorrectable handle map or trie word survived a flush and degraded
       the regions again.
     - medium
     - FLUSH_REGION rewrites unreadable words with valid codewords, rebuilds
       handle words from the shadow entries and, for a route region, the trie
       free list by scanning the node RAM. A trie node that another region
       may own is kept and never rewritten.
     - ``test_flush_after_uncorrectable_words`` and
       ``test_flush_after_uncorrectable_action_word`` in ``test_flush``. The
       kept nodes in the trie unit testbench and
       ``test_flush_spares_other_region_nodes`` in ``test_recovery``.

Review of double-slot entries
-----------------------------

The reviewer worked through ordinary operation, limits, errors and mode
changes, and the budgets of the plan with its section on double-slot entries.
The tests named below are in the double-slot modules ``test_wide_lookup``
and ``test_wide_commands``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R14
     - A wide search sampled its region's override bits at the first beat.
       The first beat is taken with the fail-closed override low, a scrub
       repair of a deny rule's tail sets the override and invalidates the
       head in the reserved cycle, the second beat follows, and SEARCH_WIDE
       falls through to a permit rule with status OK. A longer gap fits a
       whole delete, release and re-insert between the beats.
     - high
     - A wide search counts as taken at its second beat for the sampling of
       enable, type and override bits, the quarantine, the MODIFY_ACTION
       hold, FENCE and the ordering rules.
     - ``test_deny_above_permit_scrub_repair`` in ``test_wide_lookup``:
       wide searches for a deny rule above a permit rule through a repair of
       each half, on every cycle with the reserved cycle between beats and
       with gaps of several cycles, and
       ``test_deny_above_permit_delete_reinsert`` in the same module through
       a delete and re-insert, both checked per command. The message model
       (``make model``) runs the split search against pair writes.
   * - R15
     - A wide search takes two beats of the 15-in-16 schedule. IPv6 traffic
       with one narrow and one wide search per packet needs three beats a
       packet, 89 million per second on two 10GbE ports of minimum-size
       packets, against 60 million.
     - medium
     - None in the design, because it is a limit of one device. The
       specification states at most 30 million wide searches per second and
       that line rate for that traffic needs a second device. Latency is
       counted from the second beat.
     - ``test_mixed_full_rate_l2``, ``_l7`` and ``_l12`` in
       ``test_wide_lookup``: wide and narrow requests mixed at full rate, 15
       beats taken in every 16 cycles, every result ``L + 4`` cycles after
       its second beat, and the wide search rate logged.
   * - R16
     - A lost second beat paired two first halves. With A1, B1 and B2 sent
       and A2 lost, the block paired A1 with B1 and could hit a permit rule
       whose low half is all don't-care, with status OK.
     - high
     - A first beat taken while another is held ends the held one with a
       FRAMING result and is held in its place.
     - ``test_framing_cases`` in ``test_wide_lookup``, each against the
       model: lost first beat, lost second beat, two first beats in a row,
       table or tag mismatch, narrow and disabled tables sent as a pair. A
       reset between the beats is ``test_reset_between_beats`` in the same
       module.
   * - R17
     - A fetch error on a wide INSERT hid what the entry was, so its clean
       EXTENSION could only be taken as an orphan, while the plan asked for
       both entries to complete with the fetch error.
     - low
     - An EXTENSION that follows an entry whose fetch failed completes
       FETCH_ERROR.
     - ``test_wide_extension_cases`` in ``test_wide_commands``: fetch
       errors on the command, on the EXTENSION and on a narrow entry before
       an EXTENSION, each with the ring wrap between the two entries.

Review of the table swap
------------------------

The reviewer worked through ordinary operation, limits, errors and mode
changes, and the budgets of the plan with its section on atomic batches by
table swap. The tests named below are in the table swap modules
``test_swap`` and ``test_swap_faults``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R18
     - A failed batch went live. Software posts 1,000 INSERTs into the
       shadow region and the SWAP in one ring write. INSERT 700 is rejected
       (REGION_FULL, or a fetch error), fails on a device write, or the
       region degrades, and the SWAP, which checked nothing, maps the table
       to a region that lacks 300 rules or answers every search with the
       fail action. Completions trail execution, so software learns of it
       only after the swap.
     - high
     - Each region has a batch-error flag, set by any rejected or failed
       command that names the region, by a degrade, and in every region by
       a fetch error, and cleared by FLUSH_REGION and when a swap moves the
       region to another table. SWAP names the tables it commits and
       completes BATCH_FAILED, changing nothing, when the new region of a
       committed table has the flag set, is disabled or degraded, or has
       another type than the region it replaces.
     - ``test_batch_failed_rejected_insert``,
       ``test_batch_failed_device_write``, ``test_batch_failed_degraded`` and
       ``test_batch_failed_fetch_error`` in ``test_swap_faults``: each SWAP
       refused with the table unchanged, then the batch rebuilt and
       committed. ``test_swap_back_at_once`` in ``test_swap``: a swap back
       after a commit passes.
   * - R19
     - Atomicity across tables is per search, not per packet. One SWAP
       replaces a route table and its ACL table, a packet's route search is
       taken one cycle before the swap point and its ACL search one cycle
       after, and the packet is routed by the old table and filtered by the
       new one.
     - medium
     - None in the design, because the block does not know packets. The
       specification states that atomicity is per search and that software
       must order its swaps so that every pair of tables that can be live
       together is acceptable.
     - ``test_swap_route_and_acl_together`` in ``test_swap``: one SWAP of a
       route and an ACL table with searches of both on every cycle, each
       checked against the model.
   * - R20
     - A SWAP of the whole map built from a stale reading undid an earlier
       swap. Flow 1 queues a SWAP that exchanges tables 0 and 6. Flow 2
       reads the identity map and queues a SWAP that exchanges tables 2 and
       7, which also writes table 0 back to region 0. Flow 1 then flushes
       region 0, and table 0 goes empty with every completion OK.
     - medium
     - SWAP carries the map it expects and completes STALE_TABLE_MAP,
       changing nothing, when the map differs.
     - ``test_swap_stale_map`` in ``test_swap``: two SWAPs built from one
       reading of TABLE_MAP, the second refused with the map and the tables
       unchanged.

Review of the held-slot repair
------------------------------

One reviewer read the requirements, the faults being mended and the plan for
held slots (HOLD, the region taken from the region registers, stray slots,
the merge when a region is enabled and the skip on a full stray list), and
worked concrete cases through it. R24 to R26 were fixed by the repairs that
the next review covers. R23 is not fixed and stands in the README's known
issues.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R21
     - A region is disabled while a repair of one of its free slots retries
       its INVALIDATE. The hold then finds no region and a full stray list,
       or it is counted in the region in the same cycle as the disable is
       accepted, which leaves a disabled region with USED 1 and a later
       flush of another region counting a slot down that it never held.
     - high
     - A REGION_CFG write that sets or clears ENABLE answers SLVERR while a
       scrub repair is in progress.
     - test_repair_enable in the register file's unit testbench, the
       register file checker's assertion that no enable changes during a
       repair, and test_repair_failed_stray_slot
   * - R22
     - A stray hold or release meets the cycle in which a region is enabled
       over its slot, and the slot is counted twice or not at all.
     - medium
     - The interlock of R21, and the free map takes the owner and the merge
       from the same cycle's registers.
     - the stray cases of the free map's unit testbench, with a merge and an
       operation on the same region's count in one cycle
   * - R23
     - A stray slot whose INVALIDATE took effect despite its parity flag
       reads invalid and is never repaired again, so eight such slots keep
       the stray list full, and a later slot outside every region whose
       repair fails four times then makes every region enable answer SLVERR
       until reset.
     - medium
     - None yet. Listed in the README's known issues.
     - none
   * - R24
     - The start-up sweep keeps no record of a slot whose INVALIDATE failed
       in all four passes, so an INSERT can write it while it may be valid.
     - high, reported by INIT_ERROR
     - The sweep follows up to sixteen slots that failed every pass and
       hands them to the free map as kept slots (R27).
     - ``test_sweep_kept`` and the sweep phases of the arbiter's unit
       testbench
   * - R25
     - A stray slot stays valid in the device and matches searches of the
       region named in its data word, with no region fail-closed.
     - medium
     - A hit outside the region's slot range or at a kept slot answers the
       region's fail action with status FAIL_CLOSED.
     - ``test_stray_hits`` and the kept-slot cases of the lookup's unit
       testbench
   * - R26
     - A region disable accepted in the cycle in which a command for that
       region enters the execute stage is not refused, and the command runs
       on the disabled region.
     - medium
     - The check stage reads the region's enable again in the cycle after
       entry, and a command whose region was disabled completes
       TABLE_INVALID with nothing changed.
     - ``test_disable_race``, ``test_disable_race_slots_2048``, the
       disable_at_entry test of the check stage's unit testbench and its
       checker's a_ok_region_enabled

Review of the kept-slot repairs
-------------------------------

One reviewer read the requirements, the specification and the plan for four
repairs: a map of kept slots in the free map, which band searches pass over,
a fail-closed answer for a hit outside the region's range or at a kept slot,
the start-up sweep's kept slots, and a second read of a command's region
enable in the cycle after its entry. The reviewer worked concrete cases
through the plan and read no RTL. R36 is not fixed and stands in the README's
known issues. R29 was fixed later, with R37, which a test at the top level
found after the repairs had landed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R27
     - The plan kept every slot that failed the fourth sweep pass, although
       a slot with one clean INVALIDATE in any pass is invalid, since
       nothing writes the device during start-up. With transient errors at
       2 per 1,000 ops, about 43% of start-ups would keep nine or more
       slots and refuse every region enable until reset.
     - high
     - Only slots that failed every pass the sweep followed are kept. The
       sweep follows up to sixteen and starts again from a pass that failed
       on more.
     - ``test_sweep_fourth_pass_only``, ``test_sweep_follows_sixteen_slots``
       and ``test_sweep_cannot_follow_seventeen_slots`` in
       ``test_sweep_kept``, and the arbiter's unit testbench (nine slots
       failing in each pass, none twice: nothing kept)
   * - R28
     - A region enabled before START is disabled in the cycle in which the
       free map counts a sweep slot in it, so a disabled region keeps USED 1
       and a region enabled later over the slot does not count it.
     - medium
     - Region enables and disables answer SLVERR from START until
       INIT_DONE.
     - test_startup_enable in the register file's unit testbench, its
       checker's startup_no_toggle, and ``test_sweep_kept_slot_held``
   * - R29
     - An INSERT's WRITE_MASK_VALID whose response is missing (the device
       did execute it) and whose read-back also fails: until the rollback's
       INVALIDATE, searches return the rule with status OK, although the
       command completes DEVICE_ERROR, a table that never existed.
     - medium, device errors only
     - The update engine marks the head slot from the WRITE_MASK_VALID until
       a clean response or a read-back that shows the rule, or until a later
       job writes the slot. The free map's kept-slot read answers the marked
       slot as kept, so such searches fail closed.
     - ``test_insert_rollback_searches`` (at L = 2, 7 and 12) and
       ``test_insert_readback_keeps_rule`` in ``test_device_errors``,
       ``test_insert_rollback_searches_2048``,
       ``test_wide_insert_head_rollback_searches``, and the mark checks of
       the update engine's and the free map's unit testbenches
   * - R30
     - The action word of a hit at a kept slot is read before the slot is
       known to be kept, so an uncorrectable word there could degrade a
       healthy region and queue ECC_ACTION.
     - medium
     - The kept bit and the range decide before the ECC row, so such a hit
       neither degrades nor reports. The RAM-level ECC counters still count
       the word, as the specification says.
     - the kept-slot ECC cases of the lookup's unit testbench, and
       ``test_stray_hit_narrow``
   * - R31
     - If the kept bit fell before the used bit at a release, a band search
       between the two would take the empty slot for a rule.
     - high if it happened
     - One release op clears both bits in the same cycle.
     - the free map checker's a_held_map_matches and a_held_used, and
       atc_free.count
   * - R32
     - A repair that found the stray list full was skipped and left the slot
       valid and free, so a region enabled over it could be searched with a
       stale hit, and an INSERT could write into a valid slot.
     - high
     - No skip for a full list. The repair runs its INVALIDATEs, and a slot
       kept with no stray entry raises a flag that refuses every region
       enable until reset.
     - ``test_ninth_stray_slot_invalidated`` and
       ``test_ninth_stray_slot_kept_refuses_enables`` in
       ``test_kept_slots``, and test_repair_stray_full in the update
       engine's unit testbench
   * - R33
     - The second enable read closes R26 only if the register file applies a
       disable in the same cycle in which it checks the refusal.
     - medium
     - The register file checks and applies a REGION_CFG write in one cycle,
       and the check stage's checker asserts that no command is handed on
       as OK on a region that was disabled after its entry.
     - a_ok_region_enabled, and the sweep of ``test_disable_race`` over
       every cycle of the window
   * - R34
     - A command already refused by an earlier check could be refused again
       TABLE_INVALID by the second read, which for FETCH_ERROR would also
       change the batch-error flags.
     - low
     - The second read takes part only in the state check's own
       TABLE_INVALID, below every earlier reason in check order.
     - the disable_at_entry test of the check stage's unit testbench
   * - R35
     - The specification sent an ACL move to "the slot beyond its band",
       which can be a kept slot.
     - low
     - The specification now names the next band's moving rule or the free
       slot as the target, and says that kept slots are passed over.
     - ``test_kept_bands``
   * - R36
     - A freed slot that a device upset makes valid again is hit by searches
       with its old action and status OK until the scrub repairs it.
     - low, within the scrub pass time
     - None. The specification's results do not cover it, and the scrub
       finds the slot within one pass. Listed in the README's known issues.
     - none
   * - R37
     - The start-up sweep's fourth pass fails on more slots than the sixteen
       that it follows, while a region was enabled before START. Later
       enables are refused, but the enabled region takes INSERTs, and one
       writes a slot that the device still holds valid.
     - high, device errors only
     - The arbiter requests DEGRADED and FAIL_CLOSED for every region when
       the sweep loses count, before start-up ends. Such a region takes only
       READ and FLUSH_REGION until a flush has invalidated its range.
     - ``test_lost_sweep_closes_region_enabled_before_start``,
       ``test_lost_sweep_closes_region_without_failed_slot`` and
       ``test_sweep_cannot_follow_seventeen_slots`` in ``test_sweep_kept``,
       and the arbiter's unit testbench

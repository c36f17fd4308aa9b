Test plan
=========

The block is verified at the top level with cocotb on the simulator, against a
Python transaction model written from the specification (the interface
specification of this repository). The hardest units also have their own
SystemVerilog testbenches in ``dv/unit``. This plan lists the top-level tests,
the model's self-tests and the cover points, and says which invariant and
which design review case each one covers.

Running the tests
-----------------

``make test-model`` runs the model's self-tests with pytest. Each top-level
module has its own target, ``make top-<module>`` (for example ``make
top-test_commands`` or ``make top-test_moves``), and ``make test-top`` runs
them all. To run one test alone, call the runner directly, for example::

   python3 dv/run_cocotb.py --module test_commands --testcase test_handle_region

Every top-level test uses a fixed seed, sets the testbench's cycle watchdog
when it starts, logs each step, and fails on the first run of mismatches with
all of them listed in the log.

Reference model
---------------

The model in ``dv/model`` holds the region registers, the rules by handle,
the slot each rule was reported at, and the slots still held by a copy that a
failed move left behind. From these it gives:

- For a lookup, the set of acceptable answers (hit, action, status and slot).
  The status is selected in the specification's order: no table, key parity,
  fail-closed, device error, flush, ECC, hit, miss. A route region answers
  with the longest matching prefix. An ACL region answers with the matching
  rule of best priority, and any of several tied rules is accepted.
- For a command, the set of acceptable completion reasons, in the
  specification's check order. REGION_FULL is accepted only when every slot
  of the region is used, by rules or by copies left behind. TRIE_FULL is
  accepted only once the route rules could have used up the node pool, or
  after an uncorrectable free-list word has set the free list aside and
  deletes have freed fewer than two nodes since. The model checks every other
  field of the completion: index, opcode, handle, slot, moves, and the rule
  returned by READ.
- For an INSERT, the model works out the free slots of the legal window from
  the slots reported in earlier completions. If there are any, the block must
  report one of them with zero moves. Otherwise the model builds the upward
  and downward move plans of the specification and keeps those with the
  fewest moves (both on a tie), and the completion's slot and moves must match
  one of them. Where a test reads the device's op log, the moves on the bus
  must follow that plan too. The model then moves the rules, checks the order
  rules on every rule that changed, and records the moves against the
  insert's chain length. A failed INSERT keeps the moves its completion
  reports, and the rule of the failed move may also answer from the move's
  target slot.
- For a FLUSH_REGION, one new table version that empties the region and
  clears DEGRADED and FAIL_CLOSED. A flush that completes DEVICE_ERROR also
  empties the region and leaves it degraded and fail-closed.
- For a CSR write, the expected response (OKAY or SLVERR) under the region,
  ring and device-latency rules.

Every accepted change (a command that changed the table, or a register write)
makes a new table version, and the model keeps all of them. Each version
carries the window of search-issue cycles in which it may have taken effect:
from the cycle the command's last descriptor beat was read from host memory
to the cycle its completion was written. The ordering checker then gives each
search, in issue order, the oldest version that explains its result and is
not older than the version given to the search before. A search that no
allowed version explains, or that only an older version explains, is a
failure. This checks the first invariant: a search returns the table before
or after the command running when it was issued, and never goes back.
Answers are kept per version for the test's key pool, so checking is fast.
While a rule is being moved both copies are valid, so the table before the
insert answers a moved rule from either slot, and results are compared by hit
and action.

For an ACL_WIDE region the model answers a good pair with the matching rule
of best priority on the whole 280-bit key (ties accepted as above) and the
head slot, and it pairs the beats of the lookup stream by the specification's
pairing table, so it knows which beats give FRAMING results, with which tag
and in which cycle. A wide search is placed in issue order at its second
beat. For a wide INSERT or READ the model checks both completions, the
command's and the EXTENSION's, and counts two slots in USED.

After each step the tests also dump the device and compare every slot with
the model: a rule's slot holds exactly its data and mask words and is valid,
and every other slot is invalid, except a copy left behind by a failed move,
which may be either. The dump is also checked on its own for the route order
(every valid prefix below its nearest valid ancestor).

Model self-tests
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test (``dv/model/test_model.py``)
     - Checks
   * - test_route_longest_prefix_match
     - Longest prefix match over a nested chain, key bits above the key width
       ignored, a slot below a descendant refused
   * - test_lookup_status_selection
     - Every result status and the order between them
   * - test_acl_ties_accept_any
     - Tied rules give a set of answers, a better priority wins, a slot
       outside the band window refused
   * - test_reason_precedence_and_no_change
     - Each reason from one broken rule, several precedence pairs, and that a
       rejection makes no new table version
   * - test_region_full_and_moves
     - ACL and route plans upward and downward with their slots and moves, a
       wrong move count refused, a moved rule answered from either slot by the
       table before the insert, either direction accepted on a tie, a failed
       insert keeping the moves it finished, and REGION_FULL
   * - test_read_and_modify_fields
     - READ contents and MODIFY_ACTION
   * - test_ordering_checker_catches_stale_answer
     - Stale, early, late, third answers and a wrong slot are all reported
   * - test_modify_window_allows_either_then_only_new
     - Either action inside the window, never old after new
   * - test_region_csr_rules
     - Region enable, disable and write rules, DEVICE_LATENCY before and
       after START
   * - test_ring_index_rules
     - CMD_PROD and CPL_CONS legality at the edges
   * - test_flush_region_empties_and_recovers
     - FLUSH_REGION accepted on a degraded region, a clean flush empties the
       region and clears its flags, a failed one leaves it degraded and
       fail-closed, and answers that go back across the flush are reported
   * - test_move_plans_keep_order_on_random_tables
     - On 40 random route and ACL tables (fixed seed), every plan the model
       accepts keeps the order rules and moves at most the chain length, and
       REGION_FULL comes only with every slot used
   * - test_trie_free_list_set_aside
     - With the free list set aside, TRIE_FULL until deletes have freed two
       nodes (counted by the kind of prefix deleted), ACL inserts unaffected,
       and a route region's flush rebuilds the list
   * - test_ring_register_rules
     - LOG2_SIZE range, ring base and size refused while their ring is
       enabled, and START kept once written
   * - test_failed_wide_delete_after_the_head_invalidate
     - A wide DELETE stuck at its tail after a clean head: the rule no longer
       matches, USED keeps both slots, READ returns the rule at its head slot
       and UNKNOWN_HANDLE is refused, the handle stays taken in other
       regions, and FLUSH_REGION forgets it
   * - test_failed_wide_delete_at_the_head
     - A wide DELETE stuck at its head keeps the rule matching, counted and
       readable
   * - test_stuck_source_tail_of_a_pair_move
     - A pair move whose source tail is stuck after a clean head is done and
       counted as the last move, its tail slot stays used, and an uncounted
       move or a completion other than DEVICE_ERROR is refused
   * - test_stuck_narrow_insert_target
     - A failed narrow INSERT whose target stays used adds no rule, counts
       the target in USED, refuses the disable (also in a region of one slot
       that holds nothing else), gives REGION_FULL while the slot fills the
       region and REGION_DEGRADED once degraded, and FLUSH_REGION frees the
       slot so that the disable and the same INSERT are accepted

.. list-table::
   :header-rows: 1

   * - Test (``dv/model/test_soft_errors.py``)
     - Checks
   * - test_scope_by_ram
     - The regions an uncorrectable word of each RAM may degrade, and the
       region its record names
   * - test_corrected_word_changes_nothing
     - A corrected word changes no answer and degrades nothing
   * - test_uncorrectable_action_until_rewritten
     - A hit on the word's slot answers ECC with the fail action until
       MODIFY_ACTION writes the word, and the table before the write still
       answers ECC
   * - test_degradable_region_refuses
     - REGION_DEGRADED is added where a word may have degraded the region,
       never for READ or after an earlier check has refused the command
   * - test_commands_that_may_fail_ecc
     - ECC_ERROR is allowed only where a command may meet a shadow, handle,
       band or trie word, and a route INSERT failed by a trie word alone
       is told apart
   * - test_flush_rewrites_the_region
     - FLUSH_REGION rewrites the words of its own region and no other
   * - test_records_against_planted_words
     - Record codes, regions, slots and details against the planted words
   * - test_moved_copy_reads_its_new_action
     - A moved rule's copy in a slot whose word was unreadable answers with
       its action under the table before the move
   * - test_ecc_error_insert_keeps_its_moves
     - An INSERT that completes ECC_ERROR keeps the moves its completion
       reports and adds no rule

Command-path tests
------------------

All tests are in ``dv/tests/test_commands.py``. Searches run at full rate
(a request offered every cycle) during the commands unless noted, and their
results are checked by the ordering checker. Rule sets come from
``dv/tests/cases``, written by ``gen_rule_sets.py`` with its fixed seed.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_route_ipv4_insert_delete
     - 64 nested IPv4 prefixes (key width 32, /0 to /32) inserted, half
       deleted, then inserted again under the same handles with new actions.
       The first twelve commands of each kind run alone with every search for
       the key of the rule being inserted or deleted. READ of every handle,
       device contents after each phase.
     - 1, 2, 3, 5
     -
   * - test_route_ipv6_insert_delete
     - The same with 36 nested IPv6 prefixes (key width 128, up to /127 and
       /128), next to an enabled IPv4 region.
     - 1, 2, 3, 5
     -
   * - test_acl_insert_delete
     - The same with 40 ACL rules (key width 104) with tied and distinct
       priorities and overlapping masks. Four fifths of the rules go in best
       priority first. The rest go in out of order, and where their legal
       window is full the block moves rules, which the model checks against
       its plans.
     - 1, 2, 3, 5
     -
   * - test_reason_codes_change_nothing
     - Every rejection reachable from the ports, each from a descriptor that
       breaks exactly one rule: RESERVED_BITS (every reserved field and every
       field an opcode does not use), UNKNOWN_OPCODE, TABLE_INVALID (table 8
       and above, disabled and never configured regions), HANDLE_RANGE,
       UNKNOWN_HANDLE, DUPLICATE_HANDLE (also across tables), PREFIX_TOO_LONG,
       MASK_NONCONTIG, KEY_OUTSIDE_MASK, DUPLICATE_PREFIX and REGION_FULL
       (a two-slot ACL region, and a four-slot route region filled with one
       chain out of order, so that its inserts move rules). Searches, READ
       of every handle and the device contents show no change.
     - 1, 5
     -
   * - test_region_degraded_refuses_commands
     - A DELETE whose INVALIDATE fails four times (device fault injection,
       op not performed) completes DEVICE_ERROR with the rule kept. The region
       reads DEGRADED and FAIL_CLOSED, an INVALIDATE_FAILED fault is queued,
       its searches answer FAIL_CLOSED, INSERT, DELETE and MODIFY_ACTION are
       refused with REGION_DEGRADED ahead of later checks, READ still works,
       the region cannot be disabled, and an ACL region goes on normally.
       Recovery by FLUSH_REGION is in the flush tests.
     - 1, 5
     - R6 (INVALIDATE only)
   * - test_handle_region
     - DELETE, MODIFY_ACTION and READ of a handle whose rule is in another
       table give HANDLE_REGION, and TABLE_INVALID ranks before it.
     - 1, 5
     -
   * - test_handle_reuse_after_delete
     - A handle deleted and inserted again, in the same and another table,
       back to back in one batch, and a second INSERT of one handle in a
       batch (DUPLICATE_HANDLE).
     - 1, 5
     -
   * - test_delete_ancestor_then_reinsert
     - DELETE of a chain ancestor immediately followed by its re-insert with
       a new action, under the same and a new handle, with every search for
       the key that the ancestor decides.
     - 1, 2, 4
     -
   * - test_modify_action_own_searches
     - MODIFY_ACTION at L = 12 with every search for its own rule, one command
       at a time (so the version window starts at the descriptor fetch), on a
       rule and on its ancestor, four back to back, and on one of two tied
       ACL rules. Then a MODIFY_ACTION right behind an INSERT or DELETE of
       another rule, searching both keys in turn: the MODIFY_ACTION cannot
       enter the execute stage before L cycles after the bus cycle at which
       the other key changed answer, and no search issued before that may
       return the new action.
     - 1
     - R1 (in part, see below)
   * - test_read_and_fence
     - READ after INSERT and after MODIFY_ACTION. FENCE alone: no search
       issued before its descriptor was fetched returns after its completion
       is written. FENCE between commands on one handle.
     - 1
     -
   * - test_completion_ring_full_slow_host
     - 16-entry completion ring, 40 commands, host silent: CPL_PROD and
       CMD_CONS stop at 16, STATUS.EXEC_BUSY holds, IRQ_STATUS.COMPLETION set.
       The host then acknowledges one completion every 150 cycles: all 40
       arrive in order, none dropped, and no completion is written before its
       entry was freed.
     - 1
     -
   * - test_axi_backpressure_all_channels
     - Random pauses on AR, R, AW, W and B of host memory and on every
       AXI4-Lite channel (busy fractions 0.5, 0.9 and 0.2) during inserts,
       READ and deletes.
     - 1, 5
     -
   * - test_fetch_error_slverr_decerr
     - SLVERR on the first beat, DECERR on the last beat, and SLVERR on every
       beat of three descriptors in mid-ring: FETCH_ERROR, nothing changed,
       ERR_STATUS.FETCH_ERROR, three FETCH_ERROR fault records, the
       FETCH_ERRORS counter, IRQ_STATUS.FAULT, and later commands unaffected.
     - 1, 5
     -
   * - test_malformed_descriptor_mid_ring
     - Reserved bits, an unknown opcode, a bad table and three random
       64-byte descriptors among 24 good inserts.
     - 1, 5
     -
   * - test_region_disable_with_queued_commands
     - Disable of a region holding rules is refused. With the execute stage
       held (full completion ring) on a command for region 3, its disable is
       refused. With it held on another region, regions 3 and 4 are disabled
       with commands for them queued, region 3 is moved and enabled again:
       its queued inserts land in the new range, region 4's get TABLE_INVALID.
     - 1, 2, 5
     - R8
   * - test_ring_index_rules
     - With commands pending behind a full completion ring: CMD_PROD out of
       range, behind the old value, and past the ring size, CPL_CONS out of
       range, past CPL_PROD and backwards, each refused with SLVERR, the old
       value kept, the ERR_STATUS bit, one fault record, IRQ_STATUS.FAULT and
       INDEX_ILLEGAL. Legal writes (same value, partial and full
       acknowledgement) accepted. Then both rings run through their whole
       index range (twice the ring size) at least twice, at command and
       completion ring sizes 16/16, 32/16, 16/64 and 64/32.
     - 1, 5
     - R5
   * - test_device_latency_after_start
     - DEVICE_LATENCY values 0, 1, 13 and 15 refused before START, 2 and 12
       accepted, and every write refused after START, with the value kept.
     -
     -

Invariants are numbered as in the requirements: 1 a search sees the table
before or after the running command and never goes back, 2 order of route
prefixes and ACL priorities, 3 no slot valid with a partly written rule, 4
a freed slot not reused before searches issued before its invalidation have
returned, 5 a rejected command changes nothing, 6 searches never delayed or
dropped. Invariant 6 is checked in every test by the testbench itself (15
accepts in any 16 cycles with a request held, fixed latency, no lost result).
Invariant 3 is checked through search results and the device dumps between
steps, since the environment does not check device contents on every cycle.
The move and update rate tests also check in the device op log that each
write waits for the response of the one before. Invariant 4 is checked
through search results, where a slot reused too early would show as a wrong
action, and in the move and update rate tests also in the op log: no slot is
written sooner than L + 1 cycles after its INVALIDATE.

Device error tests
------------------

All tests are in ``dv/tests/test_device_errors.py`` (``make
top-test_device_errors``). Each case arms one device fault, runs one command
with searches at full rate for its own key and its ancestor's key, and checks
the completion reason exactly, the device ops at the slot, the counters and
the fault records, then READ of the handle, the same INSERT again and the
device contents.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_insert_write_data_errors
     - A /24 INSERT under its /8 ancestor whose WRITE_DATA gets the parity
       flag with the op discarded, the flag with the op performed, or no
       response with the op performed (L = 12): DEVICE_ERROR, no
       WRITE_MASK_VALID, the slot invalidated and never hit, READ
       UNKNOWN_HANDLE, and the same INSERT succeeds afterwards.
       COMMANDS_FAILED, UPDATE_DEVICE_ERROR and MISSING_RSP exact, one
       UPDATE_DEVICE_ERROR record and no other.
     - 1, 3, 5
     - R6
   * - test_insert_write_mask_valid_errors
     - The same for WRITE_MASK_VALID (L = 3). The slot is read back in every
       case. Flag with the op discarded: DEVICE_ERROR and nothing changed.
       Flag with the op performed, and no response with the op performed:
       OK, the rule in the device and returned by READ and by searches.
       Searches that hit the slot before its read-back may answer
       FAIL_CLOSED. Counters and records exact.
     - 1, 3, 5
     - R6
   * - test_delete_invalidate_retries
     - A DELETE whose INVALIDATE gets the parity flag, op discarded, once,
       twice and three times, and one whose INVALIDATE response is dropped
       once (L = 7): exactly one clean reissue after the failed attempts,
       OK, the region neither degraded nor fail-closed. UPDATE_DEVICE_ERROR
       and its record are exact after one failed attempt and only checked to
       be non-zero after two or three, because the specification does not
       say whether they count the command or each attempt.
     - 1, 5
     - R6 (INVALIDATE below four failures)
   * - test_insert_rollback_searches, test_insert_rollback_searches_latency_2,
       test_insert_rollback_searches_latency_12,
       test_insert_rollback_searches_2048 (``test_slots_2048``)
     - An INSERT whose WRITE_MASK_VALID is taken but answered with another
       tag or not at all, with a read-back that fails or shows another mask.
       Every search of the key from the write to the rollback INVALIDATE
       answers the table before the INSERT, or FAIL_CLOSED with the fail
       action. Every other key answers the table. Run at L = 2, 7 and 12, and
       at 2,048 slots. At L = 7 and 12, a rollback INVALIDATE that fails four
       times degrades the region and fail-closes it, and no search answers
       the rule.
     - 1, 3, 5
     - R29
   * - test_insert_readback_keeps_rule
     - The same write faults with a read-back that shows the rule (L = 12).
       The INSERT completes OK, and no later search fails closed.
     - 1, 5
     - R29

The stuck target tests are in ``dv/tests/test_insert_stuck_target.py``
(``make top-test_insert_stuck_target``). Each case fills a small region and
deletes one rule, so that the slot it frees is the only free slot of the new
rule's window (the model's plan is checked first). One armed fault then
discards the INSERT's WRITE_DATA and all four INVALIDATE attempts at that
slot with the parity flag, while searches of the region run at full rate.
Each case checks the completion (DEVICE_ERROR, no slot, no move), the five
discarded ops at the slot and nothing else, each after the response of the one
before, the counters (five UPDATE_DEVICE_ERROR, one COMMANDS_FAILED,
SEARCHES and FAIL_CLOSED_RESULTS equal to the results seen, no other), five
UPDATE_DEVICE_ERROR records in op order and one INVALIDATE_FAILED with the
slot and detail 4, IRQ_STATUS.FAULT, that no search hit the slot, and
REGION_STATUS degraded and fail-closed with the target counted in USED. The
degraded region must then answer READ (UNKNOWN_HANDLE for the failed handle),
refuse INSERT and DELETE with REGION_DEGRADED, fail every search closed and
refuse the disable with SLVERR. FLUSH_REGION must invalidate every slot of the
region and complete OK with the flags clear and USED 0, after which the
disable and enable are accepted and the rules and the failed rule go in again.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_acl_insert_stuck_target
     - An 8-slot ACL region of priorities 1 to 4 (a catch-all at 4, a masked
       rule at 3 over the new key) with a priority 2 rule deleted, and a
       priority 2 INSERT into its slot (L = 9). Then an empty ACL region of
       one slot, where the stuck target alone holds USED at 1 and keeps the
       disable refused.
     - 1, 2, 3, 5
     - R6
   * - test_route_insert_stuck_target
     - An 8-slot route region of a /4 over two nested chains (/8, /16, /24,
       /28 and /8, /16, /24) with the first /16 deleted, and a /20 INSERT
       between its /8 and its /24 (L = 5). The stuck target fills the region
       (USED 8).
     - 1, 2, 3, 5
     - R6

Move tests
----------

All tests are in ``dv/tests/test_moves.py`` (``make top-test_moves``). Each
test fills a small region so that the legal window of the next insert has no
free slot, then checks that the block moves exactly the rules of one of the
model's fewest-move plans. After every batch the device's op log is compared
with the ops the plans call for: for each move the target's WRITE_DATA and
WRITE_MASK_VALID, then the INVALIDATE of the source. Each op must wait for the
response of the one before, and no slot may be written sooner than L + 1
cycles after its INVALIDATE. The tests also check the MOVES counter, that no
insert moves more rules than its chain holds, REGION_STATUS.USED, READ of
every handle and the device contents. Searches run at full rate during every
command unless noted.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_chain_shift_down_ipv4
     - A /1 to /32 chain and a sibling /32 fill a 33-slot region, the lower
       /32 is deleted, and /0 goes in: the whole chain shifts down one slot
       (32 moves) and /0 takes the top slot.
     - 1, 2, 3, 4
     - R11
   * - test_chain_shift_up_ipv4
     - In a 33-slot region with an unrelated /1 in the top slot, /1 of the
       chain is inserted again and its 31 descendants shift down into the
       freed bottom slot. The top slot is then freed, and a new /32 pushes
       its 31 ancestors up into it.
     - 1, 2, 3, 4
     -
   * - test_ipv6_chain_129
     - A /1 to /128 IPv6 chain and a sibling /128 fill a 129-slot region, the
       lower /128 is deleted, and /0 goes in with 128 moves. The cycles from
       submit to completion are logged.
     - 1, 2, 3, 4
     - R11
   * - test_move_cycles
     - The /0 insert of test_chain_shift_down_ipv4 and of test_ipv6_chain_129,
       at L = 12 with the scrub running. For every cycle of each move loop it
       logs what the update engine waited for (a response, the bus, a
       quarantine, the commit of the move before, the release into the
       quarantine or a shadow read) and the reserved slots per move.
     - 1, 2, 3, 4
     -
   * - test_search_moved_key_every_cycle
     - In four five-slot route regions, a /4 goes in over a /8, /16, /24 and
       /32 chain with four moves, and only one chain member is searched, a
       different one in each region. In an ACL region, a priority 1 rule
       pushes one rule of each of four bands up while only the priority 3 rule
       is searched. A search for that key must be taken in at least 15/16
       less 0.02 of the cycles from the first to the last device op of the
       moves.
     - 1, 3, 6
     -
   * - test_move_device_errors
     - At L = 7, the second move of a four-move insert gets the parity flag on
       the target's WRITE_MASK_VALID or WRITE_DATA, with the op discarded or
       performed, or loses its response. Each completes DEVICE_ERROR with one
       move and slot 0, the target is invalidated and the second move's
       source never is, counters and records are exact, the region stays
       healthy, and the same insert then succeeds. Then the source INVALIDATE
       of a move fails four times: DEVICE_ERROR, four UPDATE_DEVICE_ERROR
       records and one INVALIDATE_FAILED, the region degraded and fail-closed
       with both copies counted in USED, READ naming either slot, INSERT
       refused with REGION_DEGRADED, and FLUSH_REGION invalidating every slot
       and recovering the region.
     - 1, 3, 4, 5
     - R6, S5
   * - test_acl_255_bands
     - A 257-slot ACL region holds one rule of each priority 0 to 255 and a
       second rule of priority 255. The higher of the two 255 rules is
       deleted, and a priority 0 insert moves one rule of every band 1 to 255
       up (255 moves).
     - 1, 2, 3, 4
     - R11
   * - test_acl_moves_up_and_down
     - Priorities 1 to 10 fill a ten-slot ACL region, and the bottom and top
       slots are freed. Priority 3 goes in with one move down rather than six
       up, and priority 8 with one move up rather than five down.
     - 1, 2
     -
   * - window_neighbour_test (free map unit testbench, ``make unit-free``)
     - Bands of three and two slots, whose first and last slots differ. The
       band window of each priority between, beside and beyond them must end
       at the lower neighbour's last slot and the upper neighbour's first
       slot, as worked out from the slots placed, on either port, and again
       after the lower band's last slot is removed.
     - 2
     -
   * - test_move_into_quarantined_slot
     - At L = 12, DELETE of the lowest rule followed at once by an INSERT
       whose first move targets the slot just freed: the WRITE_DATA comes at
       least L + 1 cycles after the INVALIDATE, and a search for the deleted
       rule's key on every cycle never returns the action of the rule moved
       in.
     - 1, 4
     -
   * - test_delete_ancestor_reinsert_full_region
     - In a full four-slot region, DELETE of a /16, an INSERT of a /20 that
       takes its slot, and the /16 again with a new action, which moves two
       rules down, all back to back. Then DELETE and re-insert under a new
       handle and back under the first one.
     - 1, 2, 4
     -
   * - test_reset_mid_move
     - At L = 12, a reset after about 20 of the 128 moves of an IPv6 insert,
       with searches at full rate. Results before the reset are checked
       against the tables before and after the insert, no search taken well
       before the reset is lost, ID reads back in the first access after the
       reset, and the held search goes in the first cycle lookup_ready rises.
       After a new start a four-move insert works.
     - 1, 6
     -
   * - test_random_near_full_seed1
     - Random INSERT, DELETE and MODIFY_ACTION in batches of eight over an
       IPv4 region of 256 slots, an IPv6 region of 128 and an ACL region of
       128, kept at about 90% full, 480 commands on seed 81, with AXI
       backpressure (0.3 on host memory, 0.2 on the registers). Device
       contents and USED every ten batches.
     - 1, 2, 3, 4, 5
     -
   * - test_random_near_full_seed2
     - The same on seed 82.
     - 1, 2, 3, 4, 5
     -

Update rate test
----------------

``dv/tests/test_update_rate.py`` (``make top-test_update_rate``) measures the
route update rate and the moves per insert under the requirements' load.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_update_rate_full_table
     - At L = 12, an IPv4 and an IPv6 route region of 2,048 slots each are
       filled with 1,844 nested prefixes each from ``gen_rule_sets.py``
       (3,688 of 4,096 slots). With a search offered on every cycle, 256
       insert and delete pairs run as one ring batch, then a burst of 256
       inserts. The block is then reset and filled again by the same
       commands, every rule must take the same slot as in the first fill,
       and the same two runs are repeated with the scrub enabled, each
       command with the same slot and moves as without the scrub. Last, with
       the scrub still on, 768 insert and delete pairs run as a stream longer
       than the 1,024-entry command ring, which is topped up while the block
       works through it. Each rate is taken from the first command's last
       descriptor beat to the last completion write, and each run's moves per
       insert are logged beside it. Every rate must reach 250,000 per second,
       the average moves per insert of each of the four runs and of all four
       together must stay at 2.0 or below, and no insert may move more rules
       than the chain length the model computes for it plus one (the model
       itself flags any insert over its chain alone). In each window with the
       scrub on, the scrub's READs and the slots they advanced must imply a
       pass of at most 10 ms, and where the overload window holds a whole turn
       of the scrub, that turn must take at most 10 ms. Searches must be taken
       in 15 of every 16 cycles of each window, and every command completes
       OK and is checked by the model, with the device op log, contents and
       USED. The figures, and where the cycles of an insert go, are logged on
       lines marked FIGURE.
     - 1, 2, 6
     - R10

Move timing tests
-----------------

``dv/tests/test_move_cycles.py`` (``make top-test_move_cycles``) runs whole
chain shifts at L = 12 with the scrub on and searches on every cycle, and
reads the cycles per move from the TCAM bus: the cycles between the first ops
of successive moves, the cycles from a response to the next op of the same
move and to the first op of the next move, and how the reserved bus cycles
of the insert were shared between update ops, scrub READs and none. The
figures are logged as the test runs, on lines marked FIGURE.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_root_chain_shift_searched
     - /1 to /32 and a sibling /32 fill a 33-slot region and the lower /32 is
       deleted. /0 goes in and the /0 to /32 chain shifts its whole length
       into the only free slot (32 moves down). /0 is then deleted and the
       other /32 pushes its 31 ancestors up into the top slot, and the lowest
       /32 is deleted, which restores the table. Over 16 rounds each of the
       32 rules that move is searched alone, on every cycle of one shift that
       moves it, and its key must be taken in at least 15/16 less 0.02 of the
       cycles of that shift's moves. Every command is checked by
       the model and the device op log, and the scrub must find no mismatch.
     - 1, 2, 3, 4, 6
     - R11
   * - test_ipv6_chain_129_cycles
     - A /1 to /128 IPv6 chain and a sibling /128 fill a 129-slot region, the
       lower /128 is deleted, and /0 goes in with 128 moves under searches
       of the whole chain, with the scrub on.
     - 1, 2, 3, 4
     - R11

A shift up through /0 itself cannot be set up at the ports. In the block as
built, a new /0 takes the highest free slot of its window, which is the
region's top slot, and no rule may sit above /0, so no free slot is ever left
above it. The upward whole-chain shifts therefore move /1 to /31.

Flush tests
-----------

All tests are in ``dv/tests/test_flush.py`` (``make top-test_flush``). Each
flush is checked in the device op log: every slot of the region is
invalidated, first attempts from the highest slot down, with no write and no
op outside the region. The completion carries slot 0 and no moves, and
REGION_STATUS, USED, the counters and the fault queue are read after it.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_flush_under_full_search_traffic
     - At L = 12, FLUSH_REGION of a route, an ACL and an IPv6 region in turn,
       with searches of every region on every cycle: the region misses from
       the flush on, exactly one INVALIDATE per slot, COMMANDS_OK counted, no
       record, READ of the flushed handles UNKNOWN_HANDLE and the other
       regions untouched. Then every rule goes in again, the ACL rules in
       reverse priority order.
     - 1, 2
     -
   * - test_flush_degraded_by_move_source
     - A five-slot region holds a /8 to /24 chain, and the /8 is deleted. A
       /28 insert must move the chain up, and the first source INVALIDATE
       fails four times: DEVICE_ERROR, both copies valid in the device, the
       region degraded and fail-closed, INVALIDATE_FAILED queued. FLUSH_REGION
       then invalidates all five slots, the move's target included, the
       region is healthy with every slot invalid, and the rules go in again.
     - 1, 3
     - R6, S5
   * - test_flush_failing_invalidate
     - A 48-slot region with 30 rules is flushed while the INVALIDATE of one
       slot fails four times: DEVICE_ERROR after 51 INVALIDATEs, exact
       counters and records, the region empty but degraded and fail-closed,
       with the failing slot counted in USED whether or not it held a rule. A
       second flush with a clean device recovers the region.
     - 1
     - R6
   * - test_flush_after_uncorrectable_words
     - Uncorrectable words, met by commands with the scrub off. Free trie
       nodes at the head of the free list: the route INSERT that meets one
       completes ECC_ERROR with an ECC_TRIE record that names no region,
       nothing is degraded, and later route inserts complete TRIE_FULL while
       ACL inserts go on. A flush of the empty IPv6 region rebuilds the list
       and rewrites the other spoiled words. A trie node on a route's path:
       that region alone is degraded. A handle map word: every region is
       degraded. Flushes recover them all, every rule goes in again, and the
       ECC walk then sweeps every RAM twice and finds nothing.
     - 1, 5
     - S6
   * - test_flush_with_queued_commands
     - At L = 12, a FLUSH_REGION followed by ACL inserts, FENCE and two READs,
       with searches: REGION_STATUS.FLUSH_ACTIVE is seen and a disable of the
       region is refused with SLVERR while the flush runs, the commands behind
       it complete in ring order, and the disable is accepted once the flush
       is done.
     - 1
     -
   * - test_flush_reset_in_flight
     - A reset 200 to 3,000 cycles after the flush's first INVALIDATE, with
       searches at full rate: ID and STATUS read in the first access after
       the reset, the held search goes in the first cycle lookup_ready rises,
       latency is fixed, every region reads 0 and no slot is valid after the
       start-up sweep. The rules and a flush then work again.
     - 6
     -
   * - test_flush_after_uncorrectable_action_word
     - An uncorrectable action word of a live rule: its searches return the
       fail action with status ECC and the region is degraded. FLUSH_REGION
       recovers the region, and the ECC walk then sweeps every RAM twice
       without meeting the word again.
     - 1
     - S6

Scrub tests
-----------

All tests are in ``dv/tests/test_scrub.py`` (``make top-test_scrub``). They
corrupt device slots through the device model and single words of the
protected RAMs through the testbench's RAM backdoor, and they read the fault
queue as a log. A corrupted slot must give exactly one SCRUB_MISMATCH with the
right cause bits and one SCRUB_REPAIR with the right outcome, nothing else,
exact counters, and a clean slot afterwards. During a live repair, searches
of the region must answer the rule when taken before the repair's reread is
answered, the fail action when taken from its first INVALIDATE until its last
WRITE_MASK_VALID is answered, and the rule again once its SCRUB_REPAIR record
has been popped. The tests take these cycles from the device op log and the
fault queue, and the ordering checker lets the override change once in each
of the two gaps between them.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_scrub_repairs_every_kind
     - With no searches, two clean passes give no record. Then rounds of 1,
       12, 12 and 12 corruptions at random slots and bits: data, mask, valid
       or the stored parity bit, in live and free slots, a quarter of the
       live data and mask ones with the parity bit flipped too. Each is found
       with the right cause and repaired within one pass of its injection.
       The regions stay healthy, the device and its parity are clean, and
       READ of every handle matches.
     -
     -
   * - test_scrub_parity_bit_alone
     - At L = 9, the stored parity bit alone flipped in a live and a free
       slot: a mismatch with the parity cause only, the live slot rewritten
       and the free one invalidated, searches of the other rules at full rate
       checked against the live repair's fail-closed window, and
       FAIL_CLOSED_RESULTS equal to the FAIL_CLOSED results seen.
     - 1, 6
     - S3
   * - test_scrub_live_repair_fails_closed
     - At L = 12, an ACL deny rule above a permit rule, and a /24 route over
       its /8, each corrupted where no search can see it (a data bit under a
       zero mask bit, with the parity bit flipped too). Searches of their keys
       run on every cycle through the repair: each is checked against the
       repair's fail-closed window, none returns the lower rule's
       action, some return FAIL_CLOSED, the repair's ops are exactly
       INVALIDATE, WRITE_DATA and WRITE_MASK_VALID, and IRQ_STATUS.FAULT and
       the irq_fault pin are set.
     - 1
     - R9
   * - test_scrub_disable_and_enable
     - With the scrub disabled for three pass times, no READ reaches the
       device, the scrub counters stay and no record is queued. Enabled
       again, it repairs the waiting corruption within one pass.
     -
     -
   * - test_scrub_reset_in_repair
     - A reset at a random point of a live repair's device ops, with searches
       at full rate: ID read in the first access after the reset,
       lookup_ready low, the held search taken in the first cycle it rises,
       and fixed latency. After a new start, three more corruptions are
       repaired and every search checks.
     - 1, 6
     -
   * - test_scrub_no_false_repair
     - At L = 4, the scrub runs while two rounds of inserts of the IPv4 rule
       set in random order, a 13-prefix chain inserted longest first into a
       40-slot region, a /4 inserted over a full five-slot chain (four moves
       down), 24 deletes with their re-inserts, and deletes of every rule go
       through, with searches on a quarter of the cycles. No record, no
       SCRUB_MISMATCHES or SCRUB_REPAIRS, more than 4,096 scrub reads, every
       search checked, and the device contents at the end. The test fails
       unless MOVES moved and a scrub pass finished during the churn.
     - 1
     - R2
   * - test_scrub_corrupted_slot_moved
     - In a five-slot region, two rules of a /12 to /24 chain are corrupted
       just before a /28 insert moves the chain up into the freed top slot.
       The moves copy from the shadow, so the copies are clean. Any repair
       agrees, rewrites or invalidates, no other record is queued, at least
       one rule moved, and the device, its parity and the searches are
       clean.
     - 1, 2
     -
   * - test_record_held_over_repair (scrub unit testbench, ``make unit-scrub``)
     - With the fault queue's ready held low, a flipped key bit gives a
       SCRUB_MISMATCH record that stays shown, unchanged, while the slot's
       repair ends. Once ready rises the queue takes exactly that record, with
       the slot, region and cause expected from the fault, and then the
       slot's SCRUB_REPAIR with outcome REWRITTEN.
     -
     -
   * - test_ecc_walk_writes_back
     - A single-bit error in a used and an unused row of each protected RAM
       (shadow entries, action bank, handle map, trie nodes, band table), one
       at a time, with the scrub on: the walk restores the row within 400,000
       cycles, ECC_CORRECTED moves, ECC_UNCORRECTABLE does not, no ECC record
       is queued and no region is degraded.
     -
     - R13
   * - test_ecc_writeback_against_host_write
     - Sixteen rules each get a single-bit error in their shadow entry and
       action word, followed 0 to 399 cycles later by a MODIFY_ACTION of the
       rule, with the walk running. ECC_UNCORRECTABLE stays 0, and READ and
       searches return the new action. The delays spread the commands over
       the walk, because the top level cannot place one inside the walk's
       read-to-write window on purpose.
     - 1
     - R3
   * - test_scrub_pass_time_full_load
     - At L = 12 with a search offered on every cycle, one whole pass with no
       updates, then the next one with route inserts and deletes offered at
       250,000 per second. Each pass must take at most 640,000 cycles (10 ms
       at 64 MHz), the updates must complete at 99% of the offered rate or
       better, all OK and checked, and no record is queued.
     - 1, 6
     -

Fault-path tests
----------------

All tests are in ``dv/tests/test_faults.py`` (``make top-test_faults``).
Around each case they read the counters, the fault queue, IRQ_STATUS and the
irq_fault pin. Every error counter that a case does not name must stay.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_fetch_protocol_errors
     - A beat with a wrong RID, an early RLAST and a missing RLAST, each on
       one descriptor among eleven commands: FETCH_ERROR, nothing changed,
       FETCH_ERRORS 3, three records and ERR_STATUS.FETCH_ERROR, the others
       normal. Then an R beat with no read outstanding: FETCH_ERRORS 1 and
       one record, charged to the next descriptor or to none.
     - 1, 5
     -
   * - test_error_rows_lookup
     - Bad key parity, the device's parity flag, a missing response and a
       wrong tag on one search each, a disabled table, misses, and an extra
       response, with searches at full rate checked by the model. Records
       plus FAULT_OVERFLOW must account for every KEY_PARITY result.
     - 1, 6
     -
   * - test_error_rows_update
     - A WRITE_DATA error on an INSERT, a WRITE_MASK_VALID error on a move,
       and an INVALIDATE that fails four times (region degraded and
       fail-closed, FAIL_CLOSED results counted), then FLUSH_REGION recovers
       the region and every rule goes in again.
     - 1, 5
     - R6
   * - test_error_rows_ecc
     - A correctable action word (results unchanged, ECC_CORRECTED counted),
       an uncorrectable action word (status ECC with the fail action,
       ACTION_ECC exact, region degraded), an uncorrectable band word met by
       an ACL INSERT (OK or ECC_ERROR, one ECC_BAND record, region degraded)
       and an uncorrectable shadow entry met by a MODIFY_ACTION (ECC_ERROR,
       one ECC_SHADOW record). FLUSH_REGION recovers each region.
     - 1, 5
     -
   * - test_trie_full
     - TRIE_FULL through the set-aside free list: an uncorrectable free node
       word fails the route INSERT that meets it with ECC_ERROR, and later
       route inserts complete TRIE_FULL with no delete, after deleting a
       prefix with rules on both sides and after one with rules on one side.
       Each refusal counts COMMANDS_REJECTED, queues nothing and leaves the
       trie RAM, the device and USED alone, while ACL inserts go on. Two
       deleted leaves free enough nodes for the refused INSERT.
     - 5
     -
   * - test_axi_errors_during_moves
     - SLVERR and DECERR on descriptor fetches among inserts that move rules,
       then SLVERR and in turn DECERR on the completion write of a READ while
       the next INSERT moves rules: the completion ring halts with
       CPL_WRITE_ERROR, and after it is enabled again the refused completion
       is written first, the held ones follow, all match the model, and
       CMD_CONS reaches CMD_PROD.
     - 1, 5
     -
   * - test_malformed_ring_reset_with_moves_and_flushes
     - A ring of inserts (many of them moving rules), flushes, deletes, a
       FENCE and ten malformed descriptors, run whole with searches at full
       rate. The same ring again with a reset 3,000 to 9,000 cycles in: ID
       read in the first access after the reset, lookup_ready low, the held
       search in the first ready cycle, then a new start runs the ring to its
       end and the state matches the model.
     - 1, 5, 6
     -
   * - test_completion_fields_after_fault
     - An OK, a rejected and a failed completion in one batch: each carries
       its index, opcode and handle and no READ fields, and COMMANDS_OK,
       COMMANDS_REJECTED and COMMANDS_FAILED split them exactly.
     - 5
     -

Recovery tests
--------------

``dv/tests/test_recovery.py``, ``dv/tests/test_recovery_scrub.py`` and
``dv/tests/test_recovery_free_map.py`` (``make top-<module>``) check how a region
gets back from an error that the block cannot attribute or cannot repair.
Where the specification lets the block degrade a region or not, a test
accepts both and checks each outcome by the model: commands of a degraded
region are refused, and its searches answer the model's rule or the fail
action, never another rule.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_flush_spares_other_region_nodes
     - The trie nodes that a /32 leaf of route region 1 took are made
       uncorrectable, and route region 0 is flushed, so its sweep meets them
       without knowing their region. Region 1 then inserts (a node freed by
       the flush would come back to it), deletes the leaf and more, and
       region 0 is filled, emptied and filled again, one command at a time,
       all checked by the model with searches of both regions. A region 1
       command that completes ECC_ERROR must have counted an uncorrectable
       word.
     - 1, 2, 5
     - S6
   * - test_move_target_kept_after_failed_invalidate
     - The first move of a four-move insert fails at its target (WRITE_DATA
       discarded with the parity flag, or WRITE_MASK_VALID performed with its
       response lost), and all four INVALIDATEs of the target fail. The
       region is degraded and fail-closed with USED counting the target, a
       flush that fails on the target again leaves USED at 1 and writes
       nothing to it, and a clean flush frees it for a full refill.
     - 1, 3, 5
     - R6, S5
   * - test_repair_rewrite_retried
     - A live repair whose WRITE_DATA fails once is retried and ends
       REWRITTEN, with the region healthy and the slot clean. Every search of
       the region is checked against the repair's fail-closed window, which
       holds through the retry.
     - 1
     - R9
   * - test_repair_outcome_agreed
     - At L = 8, a live route slot is corrupted where no search can see it
       and put back as soon as the scrub's second READ of it is on the bus,
       before the repair's own READ. One SCRUB_MISMATCH with the data cause,
       outcome AGREED, nothing written to the slot, SCRUB_MISMATCHES up by
       one and SCRUB_REPAIRS unchanged. Searches of both regions, weighted
       toward the slot's own keys, all answer the model's rule.
     - 1
     -
   * - test_repair_rewrite_fails_every_retry
     - A live repair whose WRITE_DATA fails on all four attempts ends FAILED,
       with the region degraded and fail-closed until FLUSH_REGION.
     - 1, 5
     -
   * - test_repair_outcome_failed
     - A free ACL slot that reads valid, whose four INVALIDATEs fail: outcome
       FAILED, INVALIDATE_FAILED queued, SCRUB_REPAIRS unchanged, region
       degraded and fail-closed until FLUSH_REGION.
     - 1
     -
   * - test_repair_outcome_skipped
     - A mismatch found while a FLUSH_REGION of a 2,048-slot region runs,
       whose region is degraded before the flush ends by a search that meets
       an uncorrectable action word: outcome SKIPPED, the slot left as it is,
       the flush checked by the model.
     - 1
     -
   * - test_degraded_mismatch_reported_once
     - Eight corrupted slots of an ACL region degraded by a failed DELETE,
       over five passes with the fault queue left alone: one SCRUB_MISMATCH
       per slot, no repair, SCRUB_MISMATCHES counting every comparison, and a
       later KEY_PARITY record in the queue with FAULT_OVERFLOW at 0.
     -
     -
   * - test_scrub_unreadable_shadow
     - Uncorrectable shadow entries of a live and a free route slot give
       SCRUB_UNREADABLE for each, no mismatch or repair of them, ECC_SHADOW,
       and a degraded region that a flush recovers.
     -
     -
   * - test_repair_with_fault_queue_full
     - With nobody popping, free slots with a flipped parity bit fill the
       32-record fault queue with their mismatch and INVALIDATED records,
       and then a live slot is found and rewritten, once with the queue full
       and once with one place left (a KEY_PARITY record and 15 slots). The
       popped records match the expected list in order, FAULT_OVERFLOW is 2
       and then 1, no record shows up once the queue is empty, and every
       slot is clean.
     -
     -
   * - test_repairs_between_commands (``test_recovery_free_map.py``)
     - Sixty free slots outside every region are corrupted while route rules
       are deleted and inserted again, one at a time and in batches, with
       searches on half the cycles. Every slot is repaired, every command and
       search checks, and the free map's checker assertions stay quiet (the
       simulator's exit status).
     - 1
     -

Reset tests
-----------

``dv/tests/test_resets.py`` (``make top-test_resets``) resets the block with
searches of every region on every cycle, in the middle of one kind of work
at a time. Searches before the reset must return the table before or after
the interrupted command, and only those in flight may go unanswered. In the
first cycle after the reset, ID is read, the held lookup request waits with
lookup_ready low and goes in the first cycle it rises, and the device sends a
response that nothing asked for. The AXI manager port must stay quiet until
the rings are enabled. After a new start every region is loaded from scratch,
and deletes, modifies, inserts, an insert with four moves, READ of every
handle and searches are checked by the model.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_reset_in_move_ops
     - A reset 0 to L + 2 cycles after the second move of a four-move insert
       puts its WRITE_DATA, its WRITE_MASK_VALID and its source INVALIDATE on
       the bus, one case each, at L = 7.
     - 1, 2, 3, 6
     - R7
   * - test_reset_in_commands
     - A reset around the INVALIDATE of a DELETE, inside the hold of a
       MODIFY_ACTION, and 100 to 2,000 cycles into a FLUSH_REGION, at L = 5.
     - 1, 4, 6
     - R7
   * - test_reset_in_scrub_work
     - A reset at a live repair's INVALIDATE or WRITE_DATA, and one while the
       ECC walk has written back some of 64 corrected shadow rows and not all
       of them, at L = 9.
     - 1, 6
     - R13

Long random test
----------------

``dv/tests/test_random_long.py`` and ``dv/tests/test_resets_random.py`` (``make
top-test_random_long`` and ``make top-test_resets_random``) hold one test per
named seed, three in each module so that they run in parallel. Each runs two
epochs over an IPv4 route region of 128
slots, an IPv6 route region of 48, an ACL region of 96 and a route region of
12, filled to 90% and kept between 90% and 95% full by 16 batches of 16
random commands of all six kinds, with the odd malformed descriptor, unknown
handle, handle of another region and flush. In a quarter of the batches a
device fault is armed on an update op (the parity flag, op performed or not,
or a lost response), and those commands run one at a time with the moves the
device saw. After one batch in ten a DELETE follows whose INVALIDATE fails
four times, and the degraded region is flushed. One batch in seven gets
SLVERR or DECERR on one descriptor beat.
Single-bit errors go into random RAM rows, free device slots outside the
regions are corrupted for the scrub to repair, AXI backpressure is 0, 0.3 or
0.6, the scrub runs, and searches take half the cycles. The region flags must
match the model, and only the fault codes the faults can cause may appear.
ECC_UNCORRECTABLE moves only in the RAM error cases below. Each epoch ends with a reset under traffic and an
ID read in the first access after it. A seed fails unless rules moved, a
scrub pass finished and a repair happened.

In about one batch in eight the completion write of one command answers
SLVERR or DECERR. The completion ring must halt with STATUS.CPL_HALTED,
ERR_STATUS.CPL_WRITE_ERROR, IRQ_STATUS.FAULT and one CPL_WRITE_ERROR record,
and CPL_PROD, CMD_CONS and the descriptor fetches must stand still while it is
halted. After the ring is disabled and enabled again, the refused completion
must come first at entry 0, every completion must match the model, and
COMMANDS_OK, COMMANDS_REJECTED and COMMANDS_FAILED must each move by the
number of completions with their reasons.

After batches 2, 7 and 12 of each epoch a RAM error case runs with the scrub
held off, the kinds taken in turn: an uncorrectable action word of a live rule
(status ECC with the fail action for exactly the searches that hit it,
ACTION_ECC and ECC_UNCORRECTABLE exact, one ECC_ACTION record per result or FAULT_OVERFLOW, region
degraded), a corrected action word (results unchanged, ECC_CORRECTED exact
per hit), an uncorrectable shadow entry word met by two READs (ECC_ERROR,
ECC_SHADOW records naming the region, region degraded and not fail-closed),
an uncorrectable band word met by an ACL INSERT (OK or ECC_ERROR, ECC_BAND
naming the region, region degraded), an uncorrectable handle map word met by
a READ (ECC_ERROR, ECC_HANDLE without a region, every region degraded) and an
uncorrectable word in a trie row that a rule has used, met or not by route
commands run one at a time. Each degraded region must then refuse a DELETE,
a MODIFY_ACTION and an INSERT with REGION_DEGRADED and answer a READ of a rule
whose words are sound, and is recovered by FLUSH_REGION, which must complete
OK and clear DEGRADED. At the end of an
epoch ECC_UNCORRECTABLE must equal the sum counted in the cases, so no bad
word survives its recovery. A seed fails unless a completion write failed
and three kinds of RAM error case ran. The same kinds of word with the scrub
running are in the soft error runs below.

The wide seeds add an ACL_WIDE region of 32 pairs at slot 640, kept near full
beside the others by wide INSERT and READ (each with its EXTENSION), DELETE,
MODIFY_ACTION and FLUSH_REGION from a set of 44 wide rules. About one wide
command in 14 is malformed so that the check refuses it: a reserved bit in
the INSERT or its EXTENSION, a missing EXTENSION (a FENCE follows, which then
runs on its own), an EXTENSION of another handle, or an orphan EXTENSION.
Wide searches of two beats for the rules' keys and a few misses run among the
narrow ones, about one request in six, half of them with a gap of 1, 3 or
9 cycles between the beats. The model pairs the beats, and the device faults, fetch
and completion write errors, backpressure and resets meet wide commands and
searches as they meet narrow ones. The uncorrectable and corrected action
word cases are put on a wide rule searched by wide requests, and the shadow
entry case on the head or tail entry of a wide rule. A wide seed fails also
unless pairs moved and wide searches were made and hit, and in every epoch
WIDE_SEARCHES and FRAMING must equal the wide and FRAMING results checked.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed and device latency
     - Invariants
     - Review cases
   * - test_random_long_seed401
     - 401, L = 4
     - 1, 2, 3, 4, 5, 6
     - R6
   * - test_random_long_seed402
     - 402, L = 5
     - 1, 2, 3, 4, 5, 6
     - R6
   * - test_random_long_seed403 (test_resets_random)
     - 403, L = 6
     - 1, 2, 3, 4, 5, 6
     - R6
   * - test_random_long_seed404 (test_resets_random)
     - 404, L = 7
     - 1, 2, 3, 4, 5, 6
     - R6
   * - test_random_long_wide_seed406
     - 406, L = 9, with the ACL_WIDE region
     - 1, 2, 3, 4, 5, 6
     - R6
   * - test_random_long_wide_seed408 (test_resets_random)
     - 408, L = 11, with the ACL_WIDE region. Its epoch resets come with wide
       INSERTs in flight and can cut a wide search between its beats.
     - 1, 2, 3, 4, 5, 6
     - R6
   * - test_search_ecc_counted
     - 405, L = 4: an uncorrectable action word read by 200 searches must
       count ACTION_ECC and ECC_UNCORRECTABLE once per read
     - 1
     -

Soft errors with the scrub running
----------------------------------

``dv/tests/test_random_scrub.py`` (``make top-test_random_scrub``) holds one
test per named seed in which the scrub and its ECC walk run from the first
insert to the end, so that the walk, the scrub's comparisons, searches and
commands meet flipped RAM words in an order that the scrub's timing decides.
Each seed runs over an IPv4 route region of 64 slots, an IPv6 route region of
24, an ACL region of 48 and a route region of 12, filled to 85%. Five rounds
follow. A round plants one uncorrectable word (two flipped bits in one SECDED
word) and two to four corrected ones (one flipped bit, in random rows of the
five RAMs, each row once a run), and either arms a device fault on an update
op or corrupts free device slots. Two batches of 12 random commands then run
(inserts with their moves, deletes, MODIFY_ACTION, READ, FENCE, the odd
FLUSH_REGION and malformed descriptor), the first with a search offered on
every cycle and the second on half of them, and every degraded region is
flushed with searches on every cycle. The kind of uncorrectable word is taken
in turn from a place that depends on the seed: the action word or the shadow
entry of a live rule, the action word or the shadow entry of a free slot of a
region, the band word of a priority the ACL region holds, and a trie row that
no rule has used. The first round also plants the band word of a priority that
no ACL rule uses, which only the ECC walk reads, and the last round of seed
414 plants the handle map word of a live handle. The second round ends with a
DELETE whose INVALIDATE fails on all four attempts, which leaves its region
degraded and fail-closed until the flush, so that its searches answer
FAIL_CLOSED with the fail action.

The model's soft error rules (``dv/model/atc_soft_errors.py``) give what each
word may do, and the test checks the run against them:

- Searches. A hit on a slot whose action word cannot be read answers the
  fail action with status ECC, from the table version in which the word was
  planted until the version of the command that wrote it (an INSERT or a move
  into the slot, MODIFY_ACTION of its rule, or a flush of its region). A moved
  rule's copy carries its own action. Every other answer must be exact, as in
  the other tests.
- Commands. A command of a region that a pending uncorrectable word may
  degrade may be refused with REGION_DEGRADED, and after the first such
  refusal every later command of the region but READ and FLUSH_REGION must be
  refused. A command that may meet a pending shadow entry, handle map, band
  or trie word may complete ECC_ERROR. Each command must complete within a
  bound taken from the specification: 31 cycles of bus wait and L cycles of
  response for each device op it and two scrub repairs before it may issue,
  with every op tried four times, plus the flush sweeps for FLUSH_REGION and
  an allowance of 1,500 cycles a command and 16 cycles an op for the steps
  that the specification gives no figure for.
- Region flags, read after every batch. A region the model has healthy may
  show degraded, and never fail-closed, only where a pending word may have
  degraded it. Every flush of a degraded region must complete OK and leave
  its region healthy, with no slot used.
- Fault records, collected over the run. Each ECC record must match a planted
  word in code, slot, region and detail: ECC_ACTION with the slot, its region
  and a detail of 0 or the tag of an ECC result, ECC_SHADOW with the slot, its
  region and one word bit, ECC_HANDLE with the handle and no region, ECC_BAND
  with the region and a known step (step 0, the walk's, with the row's
  priority), ECC_TRIE with no region or a route region. SCRUB_UNREADABLE must
  name an unreadable shadow entry, SCRUB_MISMATCH and SCRUB_REPAIR a
  corrupted device slot, or a SKIPPED repair of an unreadable shadow entry.
  INVALIDATE_FAILED must name the region and slot of the failing DELETE,
  with a detail of 4. No other code may appear but UPDATE_DEVICE_ERROR and
  MISSING_RSP after a device fault.
- Counters over the run. SEARCHES and each result status counter equal the
  results seen, COMMANDS_OK, COMMANDS_REJECTED and COMMANDS_FAILED the
  completions, ECC_UNCORRECTABLE lies between the ECC records and the ECC
  records plus FAULT_OVERFLOW, and SCRUB_REPAIRS, UPDATE_DEVICE_ERROR and
  MISSING_RSP equal their records when none was dropped.
- At the end, a READ of every handle, the device compared slot by slot with
  the model, and USED of every region. Each seed fails unless three planted
  uncorrectable words were met, one by the scrub (an ECC_ACTION or ECC_BAND
  record of the walk, or SCRUB_UNREADABLE), a degraded region was recovered,
  a search answered FAIL_CLOSED, a corrected word left its RAM and
  ECC_CORRECTED moved.

Where the scrub reads the words is not checked cycle by cycle, and a word that
no read met before a command rewrote it is allowed. The specification gives
no rate for the ECC walk, so the test does not require that the walk meets
every word.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed and device latency
     - Invariants
   * - test_random_scrub_seed411
     - 411, L = 6
     - 1, 2, 3, 4, 5, 6
   * - test_random_scrub_seed412
     - 412, L = 7
     - 1, 2, 3, 4, 5, 6
   * - test_random_scrub_seed414
     - 414, L = 9, a handle map word in the last round
     - 1, 2, 3, 4, 5, 6
   * - test_flush_search_reads_unreadable_action
     - 415, L = 4: searches of a rule with an unreadable action word, on
       every cycle before and during a FLUSH_REGION of its region, with the
       scrub off. ECC_UNCORRECTABLE must equal the ECC_ACTION records plus
       those dropped, and ACTION_ECC the ECC results.
     - 1

Stress tests
------------

``dv/tests/test_stress.py`` (``make top-test_stress``) combines at once what the
other tests exercise one or two at a time, to look for data corruption and
hangs. Every test runs with the scrub on, searches of every region on every
cycle and rings of 16 to 64 entries, so they wrap many times. Some tests give
the two rings different sizes, so that an index taken modulo the wrong ring's
size shows. Each batch of
commands is checked as a whole: every completion and search against the
model, every counter by its exact change (SEARCHES by the requests taken, the
result counters by the statuses seen, the response and update error counters
by the faults that fired), and every fault record by its code. A batch that
does not complete within a bound taken from the specification is a hang. Each
device op may wait 2 x ``SLOT_PERIOD`` - 1 cycles for the bus, then
``DEVICE_LATENCY_MAX`` and 8 cycles for its response, an INVALIDATE may be
tried four times, a command gets 800 cycles for its fetch, checks and
completion, and a flush 16,400 cycles for its sweeps. The testbench's own
checks catch lookup_ready or results that stop. Region status, USED, READ of
every handle and the device contents are compared with the model after each
round.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Invariants
   * - test_stress_moves_beside_flushes
     - At L = 12 with AXI backpressure, inserts that shift a full route chain
       at slot 0 and an IPv6 chain that ends at slot 4095, and ACL inserts
       across a full band table, half of them just behind a MODIFY_ACTION of
       a rule they move and each followed at once by a MODIFY_ACTION, READ or
       DELETE of a rule it moved, run in one ring around FLUSH_REGIONs
       of a 96-slot route region and a 48-slot ACL region of key width 140,
       which are filled again at once from their quarantined slots. The
       flush's INVALIDATEs fail at its top, middle and bottom slot and are
       retried.
     - 1, 2, 4, 6
   * - test_stress_device_faults_in_moves
     - At L = 5, three inserts with moves at once (route chains at both ends
       of the slot range and ACL bands), each with its own device fault:
       parity on a move's WRITE_MASK_VALID (performed or not), a dropped and a
       wrong-tag response on a move's WRITE_DATA, a rollback whose INVALIDATE
       fails twice, a source INVALIDATE retried after a dropped or wrong-tag
       response, and the new rule's WRITE_MASK_VALID failing. MODIFY_ACTION,
       READ and DELETE of the moved rules and the insert again follow at once.
       Searches meet parity errors, a dropped and a wrong-tag response and an
       extra response meanwhile. A source INVALIDATE that fails four times
       ends it, leaving two copies and a degraded region that FLUSH_REGION
       recovers.
     - 1, 2, 3, 4, 5, 6
   * - test_stress_field_limits
     - At L = 2, a one-bit route region at slot 0 with /0 and both /1, a
       one-bit ACL region, a one-slot region, an IPv6 region with /0 and /128
       of all ones and zeros, and a 140-bit ACL region ending at slot 4095,
       with handles 0 and 4095, priorities 0 and 255 and actions 0 and
       0xFFFFFFFF. Region registers and commands one past each limit are
       refused, inserts shift rules at both ends of the slot range, and
       searches use keys of all ones and zeros, bits above the key width, a
       disabled table and bad parity. Handle 4095 moves from the one-bit
       route region to the ACL region and back within one ring. At last
       searches with bad parity fill the fault queue, which must keep the
       oldest 32 KEY_PARITY records in order, with their lookup tags, and
       count the rest in FAULT_OVERFLOW. Then records of the lookup path and
       of a DELETE whose INVALIDATE fails twice come in the same cycles, and
       every record made, as the counters tell, must be queued or counted in
       FAULT_OVERFLOW.
     - 1, 2, 5
   * - test_stress_rings_and_axi_faults
     - At L = 8 with every AXI channel paused half the time, five rounds of
       about 22 commands that move rules. Fetches at the ring entries where
       the rings wrap fail by SLVERR, DECERR, a wrong RID, an early RLAST and
       a missing RLAST, an R beat comes with no read outstanding, CMD_PROD and
       CPL_CONS writes that go backwards or out of range are refused in mid
       batch, and completion writes at the wrap are refused with SLVERR and
       DECERR, which halts the ring until it is enabled again. The last round
       has all of these at once.
     - 1, 2, 5
   * - test_stress_reset_mid_everything
     - At L = 7, three resets under the same load with device faults armed
       and a ring that shifts the chain at slot 0 and moves ACL rules:
       one while a FLUSH_REGION runs, one while a move's writes are on the bus
       and one while the completion ring is full and commands wait behind it.
       The completions written before the reset are checked by the model.
       Searches taken before the first unfinished command are checked by rule
       and slot, and later ones by hit and action against the commands that
       had been fetched, applied as the model predicts them. After the reset
       the CSRs answer in the first cycle, the held lookup goes in the first
       ready cycle, and the start-up sweep meets two failing INVALIDATEs and a
       dropped response and still leaves every slot invalid.
     - 1, 2, 6
   * - test_stress_quiesce_and_halt
     - At L = 10 with AXI backpressure and fetch faults, CTRL.QUIESCE is set
       in the middle of rings that move rules. STATUS.IDLE must come within
       4,000 cycles, no AXI transaction may start and neither ring index may
       move while QUIESCE holds, and every command completes once it is
       cleared. QUIESCE is then set on a halted completion ring, which is
       enabled again under QUIESCE and must write nothing until it is
       cleared, with the refused completion first. A reset of the idle block
       ends it.
     - 1, 2, 6
   * - test_stress_soft_errors_under_moves
     - At L = 3, one bit is flipped in every action and shadow row of a full
       route chain at slot 0 and a full ACL band table, in the handle map rows
       of their rules and in band table and trie node rows, again every round
       and always the same bit of a row, while inserts move rules. The scrub's
       walk writes corrected words back while the moves rewrite the same rows.
       Every search, completion and READ must be exact, ECC_UNCORRECTABLE must
       stay 0 and no fault record may appear.
     - 1, 3
   * - test_stress_reset_one_cycle
     - At L = 4, resets that last one cycle with fault records queued and with
       none, and one of two cycles with records queued and the completion ring
       full. In the first cycle after each, ID reads back, FAULT_COUNT and both
       head registers read 0, and the block restarts clean.
     - 6
   * - test_stress_wide_pairs_at_full
     - At L = 11 with AXI backpressure, an ACL_WIDE region of eight pairs
       beside a 16-slot narrow ACL band region, with narrow and wide searches
       on every cycle, some wide ones with a gap between the beats. The wide
       region is filled to its last pair, and one more wide INSERT must
       complete REGION_FULL with its EXTENSION. In 18 rounds a device fault
       is armed in turn on WRITE_DATA, WRITE_MASK_VALID or INVALIDATE (the
       parity flag with the op performed or not, or a dropped response), and
       a DELETE and a wide INSERT at the last free pair move pairs between
       bands. A MODIFY_ACTION and a wide READ of a rule that may have moved
       follow, and a degraded region is recovered by FLUSH_REGION. Every
       other round the fetch of a wide INSERT or of its EXTENSION fails by
       SLVERR, DECERR, a wrong RID, an early RLAST or a missing RLAST. A reset
       then comes while a pair is written, ID must read back in the first
       cycle after it, and the region is filled again. Completions are
       checked with the pair moves seen on the bus, and USED, READ of every
       handle and the device contents against the model. Fails unless pairs
       moved, an armed fault fired, five fetches failed, and wide searches
       were made and hit.
     - 1, 2, 3, 5, 6

Trie node free list
-------------------

``dv/tests/test_trie_wrap.py`` (``make top-test_trie_wrap``) brings the trie
node free list round. A trial run of inserts and deletes with about 40 live
route rules wrote the same 107 trie RAM rows over some 2,000 node allocations,
so freed nodes are handed out again before unused ones, and such a run never
reaches the rest of the list. The test therefore fills the whole node RAM at
once.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Invariants
     - Review cases
   * - test_trie_free_list_wrap
     - At L = 2, an IPv4 route region of 3,072 slots and an IPv6 one of 1,024
       are filled with 4,096 prefixes none of which holds another, so about
       8,188 nodes are in use at once. Then 64 IPv4 rules are replaced, each
       DELETE followed by an INSERT, so more than 8,192 nodes have been taken.
       Both regions are flushed and rules come and go again. Searches run on a
       tenth of the cycles (half at the end), every completion and search is
       checked against the model, the device and USED at each stage, and every
       live rule is read back at the end. Nodes are counted under a
       path-compressed trie, and the test logs how many trie RAM rows were
       written.
     - 1, 2, 5
     -

Specification tests
-------------------

The modules ``dv/tests/test_spec_*.py`` (``make top-<module>``) check rules
of the interface specification that no other test asserts, one section of it
per module. Each test is short and runs against the model and the ordering
checker like the command-path tests.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_reset_values_and_read_only (``test_spec_registers``)
     - ID, VERSION and the reset values of DEVICE_LATENCY,
       GLOBAL_FAIL_ACTION, both LOG2_SIZE registers, IRQ_ENABLE, IRQ_STATUS,
       ERR_STATUS and the fault queue, STATUS.STARTED, START kept by a CTRL
       write of 0, and writes of all ones and all zeros to every read-only
       register answered OKAY and ignored.
     -
     -
   * - test_unmapped_addresses_and_strobes (``test_spec_registers``)
     - Eighteen unmapped addresses read 0 and take writes with OKAY and no
       effect on any register, and one- and two-byte writes replace the
       whole register.
     -
     -
   * - test_ring_register_rules (``test_spec_registers``)
     - LOG2_SIZE values 0 to 3 and 13 to 15 refused, base and size writes
       refused while their ring is enabled (also of the value held) and
       accepted while it is disabled, and enabling each ring restarting its
       own two indices at 0, with completions then numbered from 0.
     - 1
     -
   * - test_error_and_interrupt_bits (``test_spec_registers``)
     - ERR_STATUS and IRQ_STATUS cleared by writing ones and kept by writing
       zeros, both interrupt outputs against every IRQ_ENABLE setting, the
       CMD_PROD_ILLEGAL and CPL_CONS_ILLEGAL records (refused value, index
       kept, no region), and counters cleared by any write.
     -
     -
   * - test_fault_queue_depth_and_order (``test_spec_registers``)
     - 34 refused index writes: 32 records kept in order, FAULT_OVERFLOW 2 and
       cleared by a write, the heads reading 0 once the queue is empty, and
       FAULT_POP of an empty queue doing nothing.
     -
     -
   * - test_region_register_rules (``test_spec_registers``)
     - Region enable refused for a zero size, a range past slot 4,095, key
       widths 0, 141 and a route 129, and an overlap, and accepted at the
       edges. An enabled region refuses BASE and SIZE (also of the value
       held) and CFG changes of ACL or KEY_WIDTH, and takes its actions.
     - 1
     -
   * - test_lookup_fault_record_fields (``test_spec_faults``)
     - Fields of the KEY_PARITY, SEARCH_DEVICE_ERROR, MISSING_RSP, WRONG_TAG
       and EXTRA_RSP records, and one SEARCH on the bus for every request
       taken, bad parity and no table included.
     - 1, 6
     -
   * - test_update_fault_record_fields (``test_spec_faults``)
     - UPDATE_DEVICE_ERROR counted and queued once per failed attempt (one,
       two and three failed INVALIDATEs), its region, slot, op code and
       missing-response bit, MISSING_RSP and WRONG_TAG of an update op, and
       the INVALIDATE_FAILED record.
     - 1, 5
     - R6
   * - test_ecc_action_record_fields (``test_spec_faults``)
     - Twenty searches of an uncorrectable action word: ECC results, one
       ECC_ACTION record each with the table, slot and tag, ACTION_ECC and
       ECC_UNCORRECTABLE exact, region degraded until FLUSH_REGION.
     - 1
     -
   * - test_handle_word_ahead_of_unknown_handle (``test_spec_faults``)
     - A DELETE of a handle with no rule and an uncorrectable handle map
       word: ECC_ERROR rather than UNKNOWN_HANDLE, ECC_HANDLE without a
       region, every region degraded until its flush.
     - 5
     -
   * - test_handle_word_after_key_outside_mask (``test_spec_faults``)
     - An INSERT refused with KEY_OUTSIDE_MASK under a handle whose handle map
       word is uncorrectable: no region degraded and no record queued.
     - 5
     -
   * - test_axi_burst_attributes (``test_spec_host``)
     - Every burst on the host memory port, under backpressure: ID 0, eight
       beats of eight bytes, INCR, zero lock, cache, prot and qos, all
       strobes, WLAST on the eighth beat, an aligned address inside its ring
       and in ring order, at most four descriptor reads in flight, and one
       read and one write burst per command.
     - 1
     -
   * - test_quiesce_and_idle (``test_spec_host``)
     - QUIESCE set while a descriptor read is in flight: no AXI transaction
       starts after it, STATUS.IDLE rises with nothing outstanding, the ring
       indices stand still for 3,000 cycles, and every command completes once
       QUIESCE is cleared.
     - 1
     -
   * - test_fetch_and_completion_error_fields (``test_spec_host``)
     - FETCH_ERROR records of SLVERR, DECERR, a wrong RID, an early RLAST and
       a stray beat, and CPL_WRITE_ERROR records of SLVERR and DECERR: command
       or completion index, response and cause bits, no region.
     - 1, 5
     -
   * - test_reason_precedence_pairs (``test_spec_host``)
     - Nineteen descriptors, most breaking two rules, each completing with
       the reason first in check order, with no record and nothing changed,
       among them FLUSH_REGION of table 9, of a disabled table and with a
       handle.
     - 5
     -
   * - test_start_up_sequence (``test_spec_startup``)
     - With the rings enabled, commands pending and a lookup offered from
       reset, no descriptor read and no search before the memory clear and
       the sweep end. The sweep starts no earlier than DEVICE_LATENCY_MAX + 2
       cycles after START and invalidates every slot once, one per cycle.
     - 6
     -
   * - test_init_sweep_error_record (``test_spec_startup``)
     - Two slots failing every sweep pass: four whole passes, one
       INIT_SWEEP_ERROR record with detail 2 and no region, INIT_ERROR, and
       commands working afterwards.
     -
     -
   * - test_scrub_order_counters_and_resume (``test_spec_scrub``)
     - The scrub reads slots 0 to 4,095 in turn, two READs each, SCRUB_READS
       equal to the device READs, SCRUB_PASSES to the passes finished, no
       READ while disabled, and the walk resuming at the next slot.
     -
     -
   * - test_scrub_passes_over_flushing_region (``test_spec_scrub``)
     - No scrub READ of a slot of a 1,024-slot region while
       REGION_STATUS.FLUSH_ACTIVE reads 1 during its flush, with the walk
       reading slots below and above it in that time.
     -
     -
   * - test_scrub_read_errors_agreed (``test_spec_scrub``)
     - A scrub READ of a sound live slot that loses its response, and one of a
       free slot with the parity flag once: one SCRUB_MISMATCH with cause bit
       3, a repair that reads again and ends AGREED with nothing written,
       SCRUB_MISMATCHES 1, SCRUB_REPAIRS and UPDATE_DEVICE_ERROR 0, and for
       the lost response one MISSING_RSP naming the slot and READ.
     -
     -
   * - test_repair_ops_between_command_ops (``test_spec_scrub``)
     - 24 free slots outside every region corrupted while batches of route
       DELETE and INSERT run with the scrub on: the commands' device ops
       match the model, no repair op falls between two ops of one command,
       and every slot is repaired.
     - 1
     -

Double-slot tests
-----------------

The modules ``dv/tests/test_wide_lookup.py``,
``dv/tests/test_wide_commands.py`` and ``dv/tests/test_wide_faults.py``
(``make top-<module>``) cover double-slot entries. They run against the model and the ordering checker like the
command-path tests, with ACL_WIDE regions next to narrow route and ACL
regions. Their lookup streams are built from beats, so that a test can drop,
repeat or split beats, and every framing case is checked by the model's
pairing. The move and write tests read the device's op log and check the
pair write order: for a target, the action and then WRITE_DATA tail,
WRITE_MASK_VALID tail, WRITE_DATA head and WRITE_MASK_VALID head, and for a
source INVALIDATE head and then INVALIDATE tail, each op after the response
of the one before, and no slot written sooner than L + 1 cycles after its
INVALIDATE.

The message model's other counterexample, a device that compares the head at
LOAD_KEY rather than at SEARCH_WIDE, belongs to the TCAM device model's unit
testbench, which must change or invalidate a head between a LOAD_KEY and its
SEARCH_WIDE and see the SEARCH_WIDE answer from the head as it is then. At the
top level, test_wide_moves_every_band covers it.

.. list-table::
   :header-rows: 1

   * - Test (``test_wide_lookup``)
     - What it checks
     - Invariants
     - Review cases
   * - test_mixed_full_rate_l2, test_mixed_full_rate_l7,
       test_mixed_full_rate_l12
     - Wide and narrow requests offered on every cycle at L = 2, 7 and 12,
       over 1,000 wide requests each with more than ten pairs split by the
       reserved cycle: 15 beats taken in every 16 cycles, every result
       ``L + 4`` cycles after its last beat, no FRAMING result, the lookup
       counters against the requests, and the beat and wide search rates
       logged.
     - 1, 6
     - R15
   * - test_framing_cases
     - Each framing case against the model: a lost first beat, a lost second
       beat, two first beats in a row, table and tag mismatches, narrow and
       disabled tables sent as pairs, and bad parity on either beat, each
       counted and reported in the fault queue.
     - 1, 6
     - R16
   * - test_reset_between_beats
     - A reset while a first beat is held: it is dropped without a result,
       the second beat, held valid over the reset, is taken in the first
       ready cycle after start-up as a request of its own, and a CSR read in
       the first cycle after the reset answers.
     - 6
     - R16
   * - test_deny_above_permit_delete_reinsert
     - Wide searches for a deny rule above a permit rule while the deny rule
       is deleted and inserted again, on every cycle with pairs split by the
       reserved cycle and with gaps of several cycles between the beats,
       checked per command.
     - 1
     - R14
   * - test_deny_above_permit_scrub_repair
     - The deny rule's head and then its tail corrupted where no search
       sees it and repaired by the scrub, with wide searches for its key on
       every cycle and with gaps between the beats. Each search returns the
       deny rule or the fail action, never the permit rule.
     - 1
     - R14
   * - test_wide_device_faults
     - The parity flag, a lost response and a wrong tag on LOAD_KEY and on
       SEARCH_WIDE: the request fails closed with DEVICE_ERROR, counted and
       reported, and the requests around it are unharmed.
     - 1, 6
     -
   * - test_wide_region_cfg
     - REGION_CFG of a wide region against the model: each enable refusal
       (WIDE without ACL, an odd base or size, a key width of 0 or over the
       limit), the 9-bit KEY_WIDTH read back, the fields fixed while the
       region is enabled, USED counting two slots a rule, and a disable
       refused until USED is 0.
     - 5
     -

.. list-table::
   :header-rows: 1

   * - Test (``test_wide_commands``)
     - What it checks
     - Invariants
     - Review cases
   * - test_wide_insert_read_modify_delete_flush
     - Wide INSERT and READ as two ring entries, MODIFY_ACTION and DELETE as
       one, and FLUSH_REGION of the wide region, with wide and narrow
       searches on every cycle. Every completion, the device words of both
       slots, USED and every search against the model.
     - 1, 2, 3, 5
     -
   * - test_wide_region_full
     - A wide region of eight pairs filled out of priority order to its last
       free pair: USED counts two slots a rule, the next wide INSERT is
       REGION_FULL on both entries and changes nothing, and a DELETE makes
       room again.
     - 5
     -
   * - test_wide_extension_cases
     - Every EXTENSION case on a 16-entry ring, each with the command in the
       last entry and the next entry, posted 300 cycles late, in the first:
       pairs that complete, MISSING_EXTENSION with the next entry executed
       alone, ORPHAN_EXTENSION, EXTENSION_MISMATCH of handle and of table,
       fetch errors (SLVERR and DECERR) on the command, on the EXTENSION and
       on a narrow entry before an EXTENSION, reserved fields of both kinds
       of EXTENSION, PREFIX_TOO_LONG and KEY_OUTSIDE_MASK in either half,
       and DUPLICATE_HANDLE and UNKNOWN_HANDLE on both entries.
     - 1, 5
     - R17
   * - test_wide_moves_every_band
     - A wide region of eight pairs, one rule in each of eight bands. With
       the top pair free a priority 0 insert moves one pair of each band up,
       and with the bottom pair free a lowest-priority insert moves one pair
       of each band down. Wide searches for a rule being moved run on every
       cycle, some with gaps between the beats, and every device op and
       search is checked against the model.
     - 1, 2, 3, 4
     - R14
   * - test_wide_device_errors
     - In a move, the tail's and the head's WRITE_MASK_VALID of the
       duplicate pair with the parity flag, taken or not: the move is rolled
       back with the source pair valid, and the rollback is exactly an
       INVALIDATE of the target's tail and then one of its head. A failed
       first INVALIDATE of the source's head or tail is reissued. The
       insert's own head WRITE_MASK_VALID with the parity flag completes OK
       with no op after it when the read-back shows it took effect, and
       DEVICE_ERROR with exactly the tail and then the head invalidated when
       it did not, which is the message model's first counterexample.
     - 1, 3, 5
     -
   * - test_wide_write_faults
     - The parity flag on the tail's WRITE_DATA (op not performed), the
       tail's WRITE_MASK_VALID (performed) and the head's WRITE_DATA
       (performed) of an INSERT into a free pair, and on the tail's WRITE_DATA
       (performed) and the head's WRITE_DATA (not performed) of the duplicate
       pair of a move. The INSERT completes DEVICE_ERROR with the moves done
       before the fault, the writes stop at the failed one, both target slots
       are invalidated, the tail first, a move's source pair stays valid, one
       UPDATE_DEVICE_ERROR is counted and reported, and the region is neither
       degraded nor fail-closed.
     - 1, 3, 5
     -
   * - test_wide_scrub_repairs
     - Corruptions of the head and of the tail of live pairs and of free
       pairs, made at once: each found and repaired within one scrub pass,
       a live half by rewriting its pair, and the device clean afterwards.
     - 1, 3
     -
   * - test_wide_shadow_soft_errors
     - Single-bit errors in a head and a tail shadow entry corrected and
       counted, with READ returning both halves. A double-bit error in a
       tail entry reported as ECC_SHADOW once while it stays unreadable,
       the region degraded, and FLUSH_REGION recovering it.
     - 1
     -
   * - test_wide_reset_in_move
     - A reset on each op of a pair move, with wide searches on every
       cycle: the CSRs answer in the first cycle after the reset while
       lookup_ready is low, the held beat is taken in the first ready cycle,
       and after a new start the same rules go in again and search right.
     - 1, 6
     -
   * - test_wide_reset_in_repair
     - A reset on each device op of a scrub repair of a live pair, at L = 9,
       with wide searches on every cycle. The head or the tail of a live
       rule, in turn from case to case, has a mask bit cleared with its
       parity bit just ahead of the scrub, so no search changes until the
       repair. The repair's ops up to
       the reset must come in the repair order (INVALIDATE head and tail,
       then the pair's write order). Searches before the reset must return
       the rule until 9 cycles after the reread's mask word is answered, and
       the fail action from the second cycle before the first INVALIDATE on.
       After the reset the CSRs answer in the first cycle, lookup_ready rises
       no earlier than the memory clear and the device sweep allow, and after
       a new start the same rules go in again and search right.
     - 1, 6
     -
   * - test_wide_and_narrow_side_by_side
     - A route region, a narrow ACL region and two wide regions searched in
       random order on every cycle, pairs and narrow beats mixed, while
       inserts, deletes and modifies run in all four. Every search,
       completion and device word, and the lookup counters against the
       requests.
     - 1, 2, 3, 6
     -
   * - test_route_and_wide_moves
     - A full four-slot route region and a full wide region of three pairs,
       searched on every cycle with pairs and narrow beats mixed. A DELETE of
       an ancestor, an INSERT into its slot and the ancestor's re-insert move
       two route rules down, and a priority 0 wide insert moves two pairs up.
       Every search, completion, device op and word is checked against the
       model. It needs no RAM backdoor, so ``make gate-test`` runs it on the
       synthesized netlist.
     - 1, 2, 3, 4
     - R14
   * - test_wide_insert_rate
     - Wide inserts per second into a region 90% full of wide rules (922 of
       1,024 pairs) at L = 12 with searches offered on every cycle, as a mix
       of one insert and one delete, with the scrub off and then on. The
       rate and the moves per insert are logged. The requirements set no
       target for wide inserts.
     -
     -

The module ``dv/tests/test_wide_random_faults.py`` (``make
top-test_wide_random_faults``) holds a long random run that meets wide
searches with device faults and framing beats, and three directed tests.

The random run keeps a wide ACL region of 32 pairs, a narrow ACL region of
64 slots and a route region of 64 slots between 80% and 95% full with 40
rounds of 8 random commands, wide ones three times as often as each narrow
kind. About one wide command in 20 is refused by the check (a missing,
mismatched or orphan EXTENSION) and about one in 70 flushes the region.
Lookups run from a pool in random order at full, half or quarter rate:
wide pairs for every rule's key and a few misses, some with bad parity on a
beat or a gap between the beats, narrow searches of both narrow regions and
of a table with no region, and 24 framing sequences (a lost first or second
beat, two first beats in a row, table and tag mismatches, and narrow,
route and disabled tables sent as pairs). In three rounds of four one fault
is planted once the traffic runs: the parity flag on the next LOAD_KEY or
SEARCH_WIDE with the op taken or discarded, its response dropped or its tag
changed, or an extra response. Every completion and result is checked by
the model and the ordering check. In every round the lookup counters
(SEARCHES, WIDE_SEARCHES, FRAMING, one per result status, MISSING_RSP,
WRONG_TAG and EXTRA_RSP) must move exactly as the results and the fault say,
the fault must fail the one wide request whose op it hit (or, on a LOAD_KEY,
belong to a first beat that ended in FRAMING), and the fault records must
be exactly one per FRAMING, KEY_PARITY and DEVICE_ERROR result with its
table and tag (the device error bits included) and one per missing, wrong-tag
or extra response with its op, less those counted in FAULT_OVERFLOW. The
device must execute at most one LOAD_KEY per first beat and one SEARCH_WIDE
per good pair, and at least those whose beats had good parity and were not
discarded.

.. list-table::
   :header-rows: 1

   * - Test (``test_wide_random_faults``)
     - What it checks
     - Invariants
     - Review cases
   * - test_random_long_wide_faults_seed421
     - The random run above on seed 421 at L = 4. Fails also unless faults
       on LOAD_KEY, on SEARCH_WIDE and extra responses were planted, of all
       five kinds, a request failed by one, every framing cause was met,
       results with status OK, KEY_PARITY and NO_TABLE were seen, pairs moved
       and searches hit.
     - 1, 3, 5, 6
     - R16
   * - test_wide_region_type_change
     - A wide INSERT held by the syntax check for its EXTENSION while its
       region is disabled, made a narrow ACL region and enabled: both
       entries complete TABLE_INVALID. A narrow INSERT fetched behind a
       running FLUSH_REGION of another region while its region is narrow,
       which is then made ACL_WIDE: TABLE_INVALID, and the wide INSERT
       after it succeeds. Each change comes 300 cycles after the command's
       fetch. Searches of the table in each state against the model, with
       the kinds and statuses each state must give.
     - 1, 5
     -
   * - test_wide_region_type_change_at_take
     - The two cases above with the type write placed in the cycle after
       the syntax check takes the command, which is the second cycle after
       the R beat that ends its fetch (Wide commands). The region is
       disabled before the command is posted, and the test watches the R
       channel and the CSR write handshakes, starts the type write so that
       its handshake comes in that cycle, and fails if it came any earlier.
       The wide INSERT must complete TABLE_INVALID on both entries, and the
       narrow INSERT behind the running FLUSH_REGION TABLE_INVALID with the
       wide INSERT after it OK. Searches of the table after each change
       against the model. The specification does not give the cycle in
       which a register write takes effect after its handshake, so a take
       later than the specified cycle fails the test only once it comes
       after the write has taken effect. A run outside the suite with the
       handshake one cycle before the take still saw both commands taken
       under the old type, so the block leaves at least that one cycle
       unseen.
     - 1, 5
     -
   * - test_wide_shadow_unreadable_limit
     - Ten wide rules with one uncorrectable shadow entry each (heads and
       tails in turn), read by wide READs with the scrub off. The first
       eight give one ECC_SHADOW record each at their first read and none
       later, the ninth and tenth exactly one record at every read, since a
       wide READ reads each of its entries once (ECC). A remembered
       entry made readable and read clean frees a place, the ninth takes it
       at its next read and is then silent, and the tenth is still reported.
       Every READ completes ECC_ERROR and counts ECC_UNCORRECTABLE, and
       FLUSH_REGION recovers the region.
     - 1, 5
     -

The tests of ``test_wide_faults`` each use six regions of four pairs, filled
with one rule of each priority 1 to 4 and with the top pair then freed, so a
priority 0 INSERT moves three pairs up and a priority 5 INSERT moves none. One
device fault is armed on one slot for each case, and the command runs with
wide searches on every cycle for every rule of the region and a miss, some
with gaps between the beats, checked against the model and its ordering
checker. Each case checks the completion of the command and of its EXTENSION,
the device ops in order with the op that met the fault and whether it was
taken, the faults that fired, that no op follows a failed op before its
response, every counter (SEARCHES, WIDE_SEARCHES, FRAMING and
FAIL_CLOSED_RESULTS against the searches, the rest exact), the region, slot
and op of every fault record, REGION_STATUS and USED, and the device contents.

.. list-table::
   :header-rows: 1

   * - Test (``test_wide_faults``)
     - What it checks
     - Invariants
     - Review cases
   * - test_wide_pair_write_faults
     - At L = 7, the parity flag on WRITE_DATA of the tail (op discarded) and
       of the head (op taken) of a wide INSERT's pair, on the tail's
       WRITE_MASK_VALID of an INSERT (discarded and taken), and on WRITE_DATA
       of the tail (taken) and of the head (discarded) of the second pair
       move of a priority 0 INSERT. The pair is written in its order up to
       the failed op, then exactly the target's tail and then its head are
       invalidated, with no read-back, both entries complete DEVICE_ERROR with the moves
       finished before (0 or 1), one UPDATE_DEVICE_ERROR is counted and
       queued with its slot and op, no search for the rule being written hits
       the target pair, the source pair of a move stays valid and the region
       stays healthy. READ of the handle then gives UNKNOWN_HANDLE and the
       same INSERT goes in, with the two moves left for a move case.
     - 1, 3, 4, 5
     -
   * - test_wide_invalidate_fails_four_times
     - At L = 10, an INVALIDATE discarded with the parity flag on all four
       attempts: the source head, and the source tail after a clean head, of
       the second pair move of a priority 0 INSERT, the head, and the tail
       after a clean head, of a wide DELETE, and the tail of the first move's
       target in the rollback after its WRITE_DATA was discarded. The command
       stops after the fourth attempt with DEVICE_ERROR, one
       UPDATE_DEVICE_ERROR per failed attempt and one INVALIDATE_FAILED
       naming the region, the slot and 4 attempts, and the region is degraded
       and fail-closed from within the command's window. A failed source head
       leaves the move uncounted in the completion and in MOVES, READ names
       the source or the target pair and both pairs count in USED. A failed
       source tail after a clean head leaves that move done: 2 moves in the
       completion and in MOVES, no write of the INSERT's own rule, READ
       naming the target pair, and the tail slot counted in USED. A failed
       DELETE, at the head or at the tail after a clean head, keeps the
       rule: READ returns it at its head slot and USED counts both slots
       until the flush. A failed rollback keeps the whole target pair
       counted, and the head's INVALIDATE follows the tail's four attempts. The degraded region then refuses INSERT with REGION_DEGRADED
       and fails every search closed, and FLUSH_REGION recovers it with USED
       0, after which the rules go in again.
     - 1, 3, 4, 5
     -
   * - test_wide_insert_rollback_invalidate_fails
     - At L = 10, a priority 5 wide INSERT whose head WRITE_DATA is discarded
       with the parity flag and whose rollback INVALIDATE of the head then
       fails all four attempts, with the checks above: DEVICE_ERROR on both
       entries, five UPDATE_DEVICE_ERROR records, one INVALIDATE_FAILED, the
       region degraded and fail-closed with the whole target pair counted in
       USED, and recovered by FLUSH_REGION.
     - 1, 3, 5
     -
   * - test_wide_insert_head_rollback_searches
     - At L = 12, the rollback cases of test_insert_rollback_searches for a
       wide INSERT's head, checked with SEARCH_WIDE. The tail and then the
       head are invalidated, and both entries complete DEVICE_ERROR.
     - 1, 3, 5
     - R29

A head changed or invalidated between a LOAD_KEY and its SEARCH_WIDE is
reached only in the TCAM device model's unit testbench, not by a top-level
test.

Table swap tests
----------------

The modules ``dv/tests/test_swap.py``, ``dv/tests/test_swap_faults.py``,
``dv/tests/test_swap_wide.py`` and ``dv/tests/test_swap_edges.py``
(``make top-<module>``) cover the table map,
SWAP and the batch-error flags. The model keeps the table map with every table
version, and the tables before and after a SWAP are taken over all eight
tables at once. Every search is checked against the map as well as the rules
of the command running when it was taken, so a search taken before the swap
point must answer from the old map and one taken at it or later from the new
map, with the swap point somewhere in the SWAP's window. A wide search counts
from its second beat. The model also keeps each region's batch-error flag by
the specification's set and clear events and gives the reason of every SWAP
from it. The tests read ``TABLE_MAP`` and ``REGION_STATUS.BATCH_ERROR`` after
every SWAP and against the model, and check that a refused SWAP changes no map
entry, flag or rule.

The table swap model's counterexamples become these tests. A device that
compares the head in the region of the LOAD_KEY word is caught by
``test_wide_beats_straddle_swap`` and by the TCAM device model's unit
testbench, which must send a LOAD_KEY and a SEARCH_WIDE with different
region fields and see the pair compared in the region of the SEARCH_WIDE. A
wide search that took its region at the first beat is caught by the gaps of
``test_wide_beats_straddle_swap`` that let the SWAP complete and the old
region's flush begin between the beats.

.. list-table::
   :header-rows: 1

   * - Test (``test_swap``)
     - What it checks
     - Invariants
     - Review cases
   * - test_swap_batch_thousand_rules
     - A batch of 1,000 rules built in a spare region at full search rate,
       posted with its SWAP in one ring write, and swapped in. Searches for
       the changed keys run on every cycle across the swap point, each
       answered from the old map before it and from the new map from it on.
       The SWAP's completion is written no earlier than
       ``DEVICE_LATENCY_MAX + 7`` cycles after the last search answered from
       the old map was taken, so after that search's result.
     - 1, 6
     - R18
   * - test_swap_route_and_acl_together
     - One SWAP that replaces a route table and an ACL table together, with
       searches of both tables on every cycle, each checked per search
       against the model. Both tables change at the same swap point.
     - 1, 6
     - R19
   * - test_swap_stale_map
     - Two SWAPs built from one reading of ``TABLE_MAP``, the first
       exchanging tables 0 and 6 and the second tables 2 and 7. The second
       completes STALE_TABLE_MAP with the map, the flags and every table
       unchanged, and a later FLUSH_REGION of region 0 leaves table 0 intact.
       An expected map that is not a permutation also gives STALE_TABLE_MAP.
     - 1, 5
     - R20
   * - test_swap_bad_map_and_reserved_bits
     - BAD_TABLE_MAP for new maps with a repeated region, and RESERVED_BITS
       for each reserved field (the table field, the handle, the priority,
       word 0 bits 63:40, word 1 bits 63:56 and each key and mask word), each
       ahead of BAD_TABLE_MAP when both apply. Each completion holds handle
       0 and every other field 0, and nothing changes.
     - 5
     -
   * - test_swap_back_at_once
     - A committed SWAP followed at once by the SWAP back with the same
       commit set. The swap back passes because the old region has had no
       command since it was moved, and searches return to the old rules at
       its swap point.
     - 1
     - R18
   * - test_swap_equal_map
     - A SWAP whose new map equals the current map completes OK and changes
       nothing: the map stays, and a batch-error flag that is set stays set.
       With that flag's region in the commit set the same SWAP completes
       BATCH_FAILED.
     - 1, 5
     -
   * - test_swap_reset_mid_batch
     - A reset while a batch is being built and while its SWAP is queued,
       with searches on every cycle. After the reset ``TABLE_MAP`` reads the
       identity, every flag is clear, the CSRs answer in the first cycle, and
       the batch built again after a new start commits.
     - 1, 6
     -
   * - test_swap_first_after_reset
     - A SWAP as the first command after start-up, and a lookup in the
       first ready cycle after it, answered from the new map.
     - 1
     -
   * - test_swap_table_map_register
     - ``TABLE_MAP`` reads 0x00FAC688 after reset, bits 31:24 read 0, a write
       answers OKAY and changes nothing, and after each SWAP it reads the
       new map. ``REGION_STATUS.BATCH_ERROR`` is read-only in the same way.
     - 5
     -

.. list-table::
   :header-rows: 1

   * - Test (``test_swap_faults``)
     - What it checks
     - Invariants
     - Review cases
   * - test_batch_failed_rejected_insert
     - A batch with one INSERT rejected (REGION_FULL and DUPLICATE_HANDLE,
       in turn) and its SWAP posted behind it: the SWAP completes
       BATCH_FAILED with the map and the tables unchanged, the region's flag
       is set, and after FLUSH_REGION the batch is rebuilt and commits.
     - 1, 5
     - R18
   * - test_batch_failed_device_write
     - A batch with one INSERT that fails with DEVICE_ERROR on a device
       write: BATCH_FAILED, nothing changed, then flushed, rebuilt and
       committed.
     - 1, 5
     - R18
   * - test_batch_failed_degraded
     - The spare region degraded during the batch (an INVALIDATE that fails
       four times and an uncorrectable shadow word, in turn): BATCH_FAILED,
       nothing changed, then flushed, rebuilt and committed.
     - 1, 5
     - R18
   * - test_batch_failed_fetch_error
     - A fetch error on one entry of the batch sets every region's flag,
       and the SWAP completes BATCH_FAILED. After a flush of the spare
       region the batch is rebuilt and commits.
     - 1, 5
     - R18
   * - test_swap_degraded_disabled_commit_set
     - A degraded or disabled region and one with its flag set, each as a
       new region of a table in the commit set (BATCH_FAILED) and of a table
       outside it (committed). A type mismatch against an enabled old region
       gives BATCH_FAILED, and against a disabled one commits.
     - 1, 5
     -
   * - test_swap_old_region_flush_and_modify
     - FLUSH_REGION and MODIFY_ACTION of the old region in the cycles right
       after the swap, with searches of the old map still in flight: every
       search taken before the swap point returns the old rule and action,
       and every later search of the table sees only the new region.
     - 1, 4
     -
   * - test_swap_scrub_repair_around
     - Scrub repairs of live rules in the old and in the new region just
       before, during and after a SWAP, with searches on every cycle. Each
       search answers its rule or the fail action of the region it searched.
     - 1, 3
     -
   * - test_swap_random_long
     - A long random run of batches, SWAPs, swaps back, flushes, malformed
       SWAPs, stale maps and faults on batch commands, with searches of
       every table on every cycle. Every completion, search, flag and
       ``TABLE_MAP`` read is checked against the model.
     - 1, 3, 5, 6
     - R18, R20

.. list-table::
   :header-rows: 1

   * - Test (``test_swap_wide``)
     - What it checks
     - Invariants
     - Review cases
   * - test_wide_beats_straddle_swap
     - Wide searches of a wide table whose two beats straddle the swap
       point, back to back, with the reserved cycle and with gaps long
       enough for the SWAP to complete and the old region's flush to begin
       between the beats. Every pair answers from the region of the map at
       its second beat, never misses a rule that both tables hold, and its
       SEARCH_WIDE word carries that region.
     - 1
     -
   * - test_swap_wide_narrow_pair_open
     - A wide table swapped for a narrow region with a first beat held
       (FRAMING with the fail action of the narrow region), and a table that
       was narrow at the first beat and wide at the second (a good pair),
       each checked against the model's pairing.
     - 1, 6
     -

.. list-table::
   :header-rows: 1

   * - Test (``test_swap_edges``)
     - What it checks
     - Invariants
     - Review cases
   * - test_wide_command_counts_once
     - A wide INSERT whose EXTENSION names another region, and one whose
       EXTENSION names another handle, set the flag of the command's region
       only. A refused wide READ sets no flag, and a lone EXTENSION sets the
       flag of the region it names (none for table 9). ``REGION_STATUS`` is
       read after each step, and an equal-map SWAP committing each table,
       then four exchanges, complete BATCH_FAILED or OK by those flags.
     - 5
     -
   * - test_disable_refused_during_swap
     - An empty region outside the SWAP is disabled every few cycles, and
       enabled again after each accepted write, from the post of a 64-rule
       batch and its SWAP until after the SWAP's completion. A write whose
       whole span falls between the first new-map search and
       ``DEVICE_LATENCY_MAX + 6`` cycles after the last old-map search is
       refused with SLVERR and leaves the region enabled. A write that ends
       eight cycles before the swap point, or starts 16 cycles after the
       completion write, passes. Writes between these bounds may get either
       answer. At least one write of each kind is required.
     - 1, 5
     -
   * - test_swap_waits_for_previous_only
     - A SWAP posted with an INSERT of /0 that moves a chain of eight route
       prefixes down one slot each. The SWAP completes right after the
       INSERT, and no search taken before the response of the INSERT's last
       device write answers from the new map. Every prefix is searched on
       both tables at full rate across both commands.
     - 1, 2, 6
     -
   * - test_type_change_swap_under_traffic
     - SWAPs under searches of all eight tables at full rate: a route
       exchange with the ACL table committed in place, a disabled region
       moved in place of an enabled ACL region outside the commit set (its
       table answers NO_TABLE from the swap point on), a route and an ACL
       region exchanged outside the commit set (BATCH_FAILED when either
       table is committed), and one SWAP back to the identity. The model
       cannot pair wide beats across a SWAP that changes a table between
       wide and narrow, so the test holds narrow regions only.
     - 1, 5, 6
     -

Held-slot tests
---------------

A slot whose INVALIDATE failed every retry must stay counted as used and get
no write until an INVALIDATE of it is answered cleanly. The tests in
``dv/tests/test_kept_slots.py`` (``make top-test_kept_slots``) make the device
answer four INVALIDATEs of one slot with the parity flag and not execute them,
then read USED, try the disable, fill the slot's range with INSERTs and read
the device op log, which must show no WRITE_DATA or WRITE_MASK_VALID of the
slot before a clean INVALIDATE of it. Commands and searches are checked
against the model, which holds the slot and keeps the stray slots.
``dv/tests/test_repair_records.py`` checks the fault records of a failed
repair, and ``dv/tests/test_slots_2048.py`` runs at 2,048 slots (``make
top-test_slots_2048``, built with ``SLOT_COUNT`` 2048 because its name ends
in ``_slots_2048``).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_flush_failed_slot_stays_used
     - FLUSH_REGION of a route region in which a free slot is held valid by
       the device and its INVALIDATEs fail: DEVICE_ERROR, USED 1, the disable
       refused, no write of the slot by an overlapping region's INSERTs, and
       a clean flush that frees it. The same with a slot that held a rule.
     - 3, 4
     - R6, R21
   * - test_flush_failed_slot_of_a_pair_stays_used
     - The same in an ACL_WIDE region with the tail of a free pair stuck.
     - 3, 4
     - R6
   * - test_repair_failed_slot_stays_used
     - A scrub repair of a free slot of an enabled, empty ACL region fails
       four times: the region degraded, USED 1, the disable refused and no
       write of the slot until a flush invalidates it cleanly.
     - 3, 4
     - R6
   * - test_repair_failed_stray_slot
     - A repair of a valid slot outside every enabled region fails four
       times: records with no region, no degrade, a region enabled over the
       slot shows it in USED and never writes it, and a later clean repair
       frees it.
     - 3, 4
     - R21
   * - test_ninth_stray_slot_invalidated
     - Eight stray slots kept, then a ninth mismatch outside every region
       whose INVALIDATE is answered cleanly: the slot is freed, nothing more
       is kept, and enables are still accepted, over the strays with USED 8.
     - 3
     - R32
   * - test_ninth_stray_slot_kept_refuses_enables
     - The same with the ninth slot's four INVALIDATEs failing: outcome 3
       and its records, the slot counted in no region, searches that hit it
       FAIL_CLOSED, and every later region enable SLVERR, also after the
       strays are freed, until a reset.
     - 3
     - R32
   * - test_failed_repair_outside_regions (``test_repair_records``)
     - The four UPDATE_DEVICE_ERROR records of a failed repair outside every
       region name no region (FAULT_HEAD0 bit 11 clear), SCRUB_REPAIR gives
       outcome 3, no region is degraded, counters exact, and the next pass
       repairs the slot.
     - 5
     -
   * - test_failed_repair_inside_region (``test_repair_records``)
     - The same inside region 2: every record names region 2, the region is
       degraded and fail-closed with the slot in USED, and a flush recovers
       it.
     - 5
     - R6
   * - test_region_enable_at_slot_count (``test_slots_2048``)
     - Eight base and size cases of the enable rule at 2,048 slots: a base
       of 2040 with a size of 16 refused, a range ending at slot 2,047
       accepted, each read back.
     -
     -
   * - test_rules_at_top_slots (``test_slots_2048``)
     - A route and an ACL region ending at slot 2,047: inserts, moves,
       REGION_FULL, deletes, READs and searches checked by the model.
     - 1, 2
     -
   * - test_scrub_and_ecc_walk (``test_slots_2048``)
     - The scrub reads slots 0 to 2,047 in order, and the ECC walk writes back
       planted single-bit errors in handle map rows 2,048 and 4,095 and in the
       last row of every other RAM, with every checker bound.
     -
     - R13

The unit testbenches of the free map, the update engine and the register file
test the rules inside the block: HOLD, the stray list and its merge at a
region's enable, the hold of every slot given up by a flush or a repair, a
hold that finds the stray list full (``stray_lost``), and region enables and
disables refused while a repair is in progress and from START until
INIT_DONE (test_startup_enable). The register file's and the shadow's
testbenches also run at 2,048 slots.

Kept-slot tests
---------------

A kept slot holds no rule. ``dv/tests/test_kept_bands.py`` (``make
top-test_kept_bands``) puts one inside the span of an ACL or ACL_WIDE band
and inserts around it, ``dv/tests/test_sweep_kept.py`` keeps slots in the
start-up sweep, and ``dv/tests/test_stray_hits.py`` searches for the words of
stray and kept slots. Every command, search and device op is checked against
the model, which passes over kept slots in its ACL plans and accepts the
fail-closed answer where a kept slot may be the device's lowest match. The
device op log must show no WRITE_DATA or WRITE_MASK_VALID whose content comes
from a kept slot and no command's INVALIDATE of it. The modules whose names
end in ``_slots_2048`` run their cases at 2,048 slots.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Invariants
     - Review cases
   * - test_stray_slot_inside_acl_bands (``test_kept_bands``)
     - A stray slot merged into an ACL region at its enable, then INSERTs
       with priorities 1, 1, 1, 0, 0, 0, 0 that move rules upward past it,
       a full region and three downward rounds: the slot is never moved,
       the rules stay in priority order, searches for its word fail closed,
       and a clean repair frees it.
     - 1, 2, 3
     - R35
   * - test_stray_pair_inside_wide_bands (``test_kept_bands``)
     - The same in an ACL_WIDE region with a stray pair.
     - 1, 2, 3
     - R35
   * - test_kept_slot_in_a_degraded_band (``test_kept_bands``)
     - Kept slots from a failed flush, a failed repair between two members
       of a band and a stuck move target, with INSERTs after the recovery.
     - 2, 3
     -
   * - test_kept_tail_in_a_degraded_wide_band (``test_kept_bands``)
     - A kept tail in an ACL_WIDE region's band.
     - 2, 3
     -
   * - test_sweep_kept_slot_held (``test_sweep_kept``)
     - A slot valid before START whose INVALIDATE fails in all four passes:
       INIT_DONE and INIT_ERROR, the slot in USED of the region enabled over
       it, no write of it by sixteen INSERTs, searches for its word fail
       closed, and an enable written during the sweep answers SLVERR.
     - 3
     - R24, R28
   * - test_sweep_fourth_pass_only (``test_sweep_kept``)
     - A slot failing every pass is kept, and slots with one clean
       INVALIDATE in an earlier pass are not.
     - 3
     - R27
   * - test_sweep_missing_response_in_fourth_pass (``test_sweep_kept``)
     - A missing response in the last pass, with a region enabled before
       START whose disable during the sweep answers SLVERR.
     - 3
     - R27, R28
   * - test_eight_sweep_strays_kept, test_ninth_sweep_stray_refuses_enables
       (``test_sweep_kept``)
     - Eight kept start-up slots outside every region are eight stray
       slots, and a ninth makes every later region enable answer SLVERR.
     - 3
     - R27
   * - test_sweep_follows_sixteen_slots,
       test_sweep_cannot_follow_seventeen_slots (``test_sweep_kept``)
     - Sixteen slots failing every pass are followed and kept, and
       seventeen make every later region enable answer SLVERR, and every
       region, enabled or not, is degraded and fail-closed until a
       FLUSH_REGION.
     - 3
     - R27, R37
   * - test_lost_sweep_closes_region_enabled_before_start
       (``test_sweep_kept``)
     - A lost sweep with a region enabled before START that holds a lost
       slot: its searches fail closed and its INSERTs complete
       REGION_DEGRADED with no device write. After a FLUSH_REGION of the
       region, INSERTs fill it and write the lost slot only once it is
       invalid.
     - 3, 5
     - R37
   * - test_lost_sweep_closes_region_without_failed_slot
       (``test_sweep_kept``)
     - The same with a region enabled before START that holds no lost slot,
       the lost slots lying outside every region. A region set up but not
       enabled stays degraded.
     - 3, 5
     - R37
   * - test_stray_hit_narrow (``test_stray_hits``)
     - Valid device slots below and above an ACL region, a route region's
       stray, and kept slots inside a region enabled over them: FAIL_CLOSED
       with the fail action, before and after the scrub found them, the
       normal answer where a rule matches at a lower slot,
       FAIL_CLOSED_RESULTS exact and no ECC_ACTION record.
     - 1, 3
     - R25, R30
   * - test_stray_hit_wide (``test_stray_hits``)
     - The same for wide searches, with stray pairs below and above an
       ACL_WIDE region and a kept pair inside another.
     - 1, 3
     - R25
   * - test_disable_race_insert, test_disable_race_insert_backpressure,
       test_disable_race_wide_insert, test_disable_race_rule_commands,
       test_disable_race_flush (``test_disable_race``, and the two INSERT
       cases of ``test_disable_race_slots_2048``)
     - A disable of the command's region written d cycles after CMD_PROD,
       for every d over the window from posting to completion, for INSERT,
       wide INSERT, DELETE, MODIFY_ACTION, READ and FLUSH_REGION: either
       SLVERR and OK, or OKAY and TABLE_INVALID with no device op, USED 0
       and searches unchanged, never OKAY and OK.
     - 1, 5
     - R26, R33

Design review cases
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Covered by
   * - R1 MODIFY_ACTION seen too early
     - test_modify_action_own_searches, with the weakness described below
   * - R2 scrub flags a freshly written slot
     - test_scrub_no_false_repair
   * - R3 scrub write-back undoes a newer write
     - test_ecc_writeback_against_host_write, which cannot aim a command at
       the walk's read-to-write window, and the walk cases of the unit
       testbenches of the shadow, the trie and the free map, which force the
       race in both orders
   * - R4 power-up RAM contents
     - test_start_from_random_state (``dv/tests/test_lookup_random_init.py``,
       run from random initial design state)
   * - R5 ring index rules
     - test_ring_index_rules
   * - R6 device error with uncertain outcome
     - test_region_degraded_refuses_commands, the device error tests for the
       writes of an insert and INVALIDATE retries, test_move_device_errors,
       test_flush_degraded_by_move_source, test_flush_failing_invalidate,
       test_error_rows_update, test_move_target_kept_after_failed_invalidate,
       test_acl_insert_stuck_target, test_route_insert_stuck_target
       and the random long tests
   * - R7 AXI transactions in flight at reset
     - test_reset_under_traffic (lookup-path tests) and the reset tests
   * - R8 region disabled with a command past the syntax check
     - test_region_disable_with_queued_commands
   * - R9 scrub repair fails open
     - test_scrub_live_repair_fails_closed
   * - R10 insert budget
     - test_update_rate_full_table
   * - R11 move list size
     - test_ipv6_chain_129 and test_acl_255_bands, and the /0 to /32 shift of
       test_chain_shift_down_ipv4
   * - R12 CI run time and formal depth
     - not in this plan (runs)
   * - R13 ECC walk of every RAM
     - test_ecc_walk_writes_back, and the walk cases of the unit testbenches
       of the shadow (shadow entries, handle map, action bank), the trie and
       the free map (band table)
   * - S1 handle of another region
     - test_handle_region
   * - S2 device latency changed after start
     - test_device_latency_after_start
   * - S3 array parity on a slot
     - test_array_parity_on_hit (lookup-path tests) and
       test_scrub_parity_bit_alone
   * - S4 command with bad parity
     - not in this plan (the TCAM device model's unit testbench)
   * - S5 flush trusts the free map
     - test_flush_degraded_by_move_source, and the last case of
       test_move_device_errors
   * - S6 uncorrectable words survive a flush
     - test_flush_after_uncorrectable_words,
       test_flush_after_uncorrectable_action_word and
       test_flush_spares_other_region_nodes
   * - R14 wide search override sampled at the first beat
     - test_deny_above_permit_scrub_repair,
       test_deny_above_permit_delete_reinsert and test_wide_moves_every_band,
       and the message model
   * - R15 wide search rate
     - test_mixed_full_rate_l2, test_mixed_full_rate_l7 and
       test_mixed_full_rate_l12
   * - R16 lost second beat pairs two first halves
     - test_framing_cases, test_reset_between_beats and
       test_random_long_wide_faults_seed421
   * - R17 EXTENSION after a failed fetch
     - test_wide_extension_cases
   * - R18 a failed batch goes live
     - test_batch_failed_rejected_insert, test_batch_failed_device_write,
       test_batch_failed_degraded, test_batch_failed_fetch_error and
       test_swap_back_at_once
   * - R19 atomicity per search, not per packet
     - test_swap_route_and_acl_together
   * - R20 a stale SWAP undoes an earlier one
     - test_swap_stale_map
   * - R21 a region enabled or disabled while a repair runs
     - test_repair_enable in the register file's unit testbench, and
       test_repair_failed_stray_slot and test_flush_failed_slot_stays_used
   * - R22 a merge at enable races a stray hold or release
     - the stray cases of the free map's unit testbench
   * - R23 (known issue)
     - none, listed in the README's known issues
   * - R24 start-up slot failing every pass
     - test_sweep_kept_slot_held
   * - R25 stray slot matched by searches
     - test_stray_hit_narrow and test_stray_hit_wide
   * - R26 disable in a command's entry cycle
     - test_disable_race and test_disable_race_slots_2048
   * - R27 start-up keeps slots known to be invalid
     - test_sweep_fourth_pass_only, test_sweep_follows_sixteen_slots and
       test_sweep_cannot_follow_seventeen_slots
   * - R28 a region changed while sweep slots are counted
     - test_sweep_kept_slot_held, test_sweep_missing_response_in_fourth_pass
       and test_startup_enable in the register file's unit testbench
   * - R29 a failed INSERT seen before its rollback
     - test_insert_rollback_searches, test_insert_readback_keeps_rule,
       test_insert_rollback_searches_2048 and
       test_wide_insert_head_rollback_searches
   * - R30 ECC side effects of a kept-slot hit
     - test_stray_hit_narrow and the lookup's unit testbench
   * - R31 kept bit and used bit at a release
     - the free map checker and atc_free.count
   * - R32 a skipped repair leaves a valid free slot
     - test_ninth_stray_slot_invalidated and
       test_ninth_stray_slot_kept_refuses_enables
   * - R33 the second enable read and the register write cycle
     - test_disable_race
   * - R34 check order of the second enable read
     - the check stage's unit testbench
   * - R35 the specification's ACL move target
     - test_stray_slot_inside_acl_bands and test_stray_pair_inside_wide_bands
   * - R36 a freed slot made valid by an upset (known issue)
     - none, listed in the README's known issues
   * - R37 a region enabled before START after a lost sweep
     - test_lost_sweep_closes_region_enabled_before_start,
       test_lost_sweep_closes_region_without_failed_slot and
       test_sweep_cannot_follow_seventeen_slots

Lookup-path tests
-----------------

``dv/tests/test_lookup.py`` holds the lookup-path tests: full-rate searches,
latency at L = 2, 7 and 12 under inserts and deletes, key parity, no table,
device parity, missing, wrong-tag and extra responses, array parity on a hit,
fail-closed after four failed INVALIDATEs, and reset under traffic (R7). They
use the same model and checker.

Cover points
------------

Each cover point is written as a covergroup or a cover property in the
testbench's cover module (``dv/tb/atc_tb_cover.sv``, bound to the top level),
and ``make coverage`` counts it over the unit and top-level runs under
Verilator. A point at 0 fails the run unless the coverage exclusion list gives
its reason. A name in the third column stands for every bin below it. The
tests that the coverage exclusion list keeps to the simulator count no cover
point, so each point must be reached by a test that runs under coverage. The
reset points count only after the first reset, so random start values count
nothing.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
     - Cover property or bins
   * - Every opcode
     - INSERT, DELETE and READ in every test, MODIFY_ACTION in
       test_modify_action_own_searches and the random tests, FENCE in
       test_read_and_fence and test_ring_index_rules, FLUSH_REGION in the
       flush tests, test_move_device_errors and the random long tests
     - ``atc_tb_cover.completion_cg.opcode``
   * - Every reason code
     - test_reason_codes_change_nothing, test_handle_region,
       test_fetch_error_slverr_decerr, test_region_degraded_refuses_commands,
       DEVICE_ERROR in the device error, move and flush tests, TRIE_FULL in
       test_trie_full and test_flush_after_uncorrectable_words, ECC_ERROR in
       test_error_rows_ecc, test_trie_full and
       test_flush_after_uncorrectable_words
     - ``atc_tb_cover.completion_cg.reason``
   * - Every result status
     - OK, KEY_PARITY and NO_TABLE in every command test's pool, FAIL_CLOSED
       in test_region_degraded_refuses_commands and the live repair tests,
       DEVICE_ERROR in the lookup-path tests and test_error_rows_lookup, ECC
       in test_error_rows_ecc and test_flush_after_uncorrectable_action_word
     - ``atc_tb_cover.result_cg.status``
   * - Route prefix lengths /0, /1 to /32, and up to /128
     - test_route_ipv4_insert_delete, test_route_ipv6_insert_delete,
       test_chain_shift_down_ipv4, test_ipv6_chain_129
     - ``atc_tb_cover.prefix_cg.length``
   * - ACL tie answered by either rule
     - test_acl_insert_delete, test_modify_action_own_searches
     - ``atc_tb_cover.cover_acl_tie`` (an ACL INSERT accepted at the priority
       of a rule already in its region)
   * - Search on the key of the running command, every cycle
     - the first twelve commands of each insert and delete phase,
       test_delete_ancestor_then_reinsert, test_modify_action_own_searches
       (own key searched), test_repairs_between_commands and
       test_wide_invalidate_fails_four_times (every search on it)
     - ``atc_tb_cover.cover_own_key_search``,
       ``atc_tb_cover.cover_own_key_every_search`` (a command during which
       every accepted search, eight or more, was for its key)
   * - Search on the key of a rule being moved, every cycle of the move
     - test_search_moved_key_every_cycle (each member of a route chain in
       turn, and an ACL rule)
     - ``atc_tb_cover.cover_move_search_source``,
       ``atc_tb_cover.cover_move_search_target``
   * - Whole chain shifted into the only free slot, down and up
     - test_chain_shift_down_ipv4, test_chain_shift_up_ipv4,
       test_ipv6_chain_129
     - ``atc_tb_cover.cover_route_chain_shift_33``,
       ``atc_tb_cover.cover_route_chain_shift_129``
   * - Moves up and down in route and ACL regions, and ties
     - test_chain_shift_up_ipv4, test_acl_moves_up_and_down,
       test_region_full_and_moves (model)
     - ``atc_tb_cover.move_cg.kind_direction``
   * - One move in each of 255 ACL bands
     - test_acl_255_bands
     - ``atc_tb_cover.cover_acl_255_bands``
   * - Device error on each write of a move, op performed or not, and on the
       source INVALIDATE
     - test_move_device_errors
     - ``atc_tb_cover.move_error_cg.op`` (by op, not by whether it was
       performed)
   * - Move into a slot still in quarantine
     - test_move_into_quarantined_slot
     - ``atc_tb_cover.cover_move_waits_quarantine``
   * - Completion ring full, execute stage held
     - test_completion_ring_full_slow_host, test_region_disable_with_queued_commands,
       test_ring_index_rules
     - ``atc_tb_cover.cover_completion_ring_full``
   * - Ring wrap at 16, 32 and 64 entries
     - test_ring_index_rules
     - ``atc_tb_cover.ring_wrap_cg``
   * - Fetch error on first beat, last beat, all beats; SLVERR and DECERR
     - test_fetch_error_slverr_decerr
     - ``atc_tb_cover.fetch_error_cg``,
       ``atc_tb_cover.cover_fetch_error_all_beats``
   * - Wrong RID, early and missing RLAST, stray R beat
     - test_fetch_protocol_errors
     - ``atc_tb_cover.cover_fetch_wrong_rid``,
       ``atc_tb_cover.cover_fetch_early_rlast``,
       ``atc_tb_cover.cover_fetch_missing_rlast``,
       ``atc_tb_cover.cover_fetch_stray_beat``
   * - Completion write error, then the ring enabled again
     - test_axi_errors_during_moves
     - ``atc_tb_cover.cover_completion_write_error``,
       ``atc_tb_cover.cover_completion_ring_restarted``
   * - Backpressure on every AXI channel
     - test_axi_backpressure_all_channels, the random long tests
     - ``atc_tb_cover.cover_stall_ar``, ``atc_tb_cover.cover_stall_r``,
       ``atc_tb_cover.cover_stall_aw``, ``atc_tb_cover.cover_stall_w``,
       ``atc_tb_cover.cover_stall_b``, ``atc_tb_cover.cover_stall_lite_b``,
       ``atc_tb_cover.cover_stall_lite_r``
   * - Flush of a healthy, a degraded and an empty region, and a flush that
       fails
     - test_flush_under_full_search_traffic, test_flush_degraded_by_move_source,
       test_flush_after_uncorrectable_words, test_flush_failing_invalidate
     - ``atc_tb_cover.cover_flush_healthy``,
       ``atc_tb_cover.cover_flush_degraded``,
       ``atc_tb_cover.cover_flush_empty``,
       ``atc_tb_cover.cover_flush_failed``
   * - Scrub mismatch causes data, mask, valid and parity, in live and free
       slots
     - test_scrub_repairs_every_kind, test_scrub_parity_bit_alone
     - ``atc_tb_cover.repair_cg.data``, ``atc_tb_cover.repair_cg.mask``,
       ``atc_tb_cover.repair_cg.valid``, ``atc_tb_cover.repair_cg.parity``
       (by cause, not by live or free slot)
   * - Repair outcomes agreed, invalidated and rewritten
     - test_repair_outcome_agreed, test_scrub_repairs_every_kind,
       test_scrub_corrupted_slot_moved
     - ``atc_tb_cover.repair_cg.outcome``
   * - Repair outcomes failed and skipped, a rewrite retried
     - test_repair_outcome_failed, test_repair_rewrite_fails_every_retry,
       test_repair_outcome_skipped, test_repair_rewrite_retried
     - ``atc_tb_cover.repair_cg.outcome``
   * - Single-bit error in a used and an unused row of each protected RAM
     - test_ecc_walk_writes_back
     - ``atc_tb_cover.cover_corrected_shadow``,
       ``atc_tb_cover.cover_corrected_action``,
       ``atc_tb_cover.cover_corrected_handle``,
       ``atc_tb_cover.cover_corrected_trie``,
       ``atc_tb_cover.cover_corrected_band`` (corrected by the ECC walk, by
       RAM, not by used or unused row)
   * - Uncorrectable word in each protected RAM
     - test_error_rows_ecc (action, shadow, band),
       test_flush_after_uncorrectable_words (trie node, free list, handle map)
     - ``atc_tb_cover.cover_uncorrectable_shadow``,
       ``atc_tb_cover.cover_uncorrectable_action``,
       ``atc_tb_cover.cover_uncorrectable_handle``,
       ``atc_tb_cover.cover_uncorrectable_trie``,
       ``atc_tb_cover.cover_uncorrectable_band``
   * - Reset in the middle of a move, a flush, a repair and a ring
     - test_reset_mid_move, test_flush_reset_in_flight,
       test_scrub_reset_in_repair,
       test_malformed_ring_reset_with_moves_and_flushes, the random long tests
     - ``atc_tb_cover.cover_reset_in_move``,
       ``atc_tb_cover.cover_reset_in_flush``,
       ``atc_tb_cover.cover_reset_in_repair``,
       ``atc_tb_cover.cover_reset_in_ring``
   * - Reset in each device op of a move, in a DELETE, a MODIFY_ACTION, a
       FLUSH_REGION, a repair and an ECC write-back
     - test_reset_in_move_ops, test_reset_in_commands, test_reset_in_scrub_work
     - ``atc_tb_cover.cover_reset_in_move``,
       ``atc_tb_cover.cover_reset_in_flush``,
       ``atc_tb_cover.cover_reset_in_repair``
   * - Framing cases of a wide request: a lone second beat (lost first
       beat), a held first beat ended by another first beat (two first beats
       in a row), table and tag mismatches, and a pair on a narrow and on a
       disabled table
     - test_framing_cases, test_reset_between_beats (a lone second beat),
       test_wide_region_cfg and the wide reset tests (a disabled table)
     - ``atc_tb_cover.wide_framing_cg.cause`` (the case that the pairing
       table gives each accepted beat, worked out from the ports and the
       region registers)
   * - Lost second beat: a held first beat ended by the next request's first
       beat, which then completes a good pair
     - test_framing_cases, test_wide_device_faults
     - ``atc_tb_cover.cover_wide_lost_second_beat``
   * - Reset while a first beat is held
     - test_reset_between_beats, test_wide_reset_in_move,
       test_wide_reset_in_repair
     - ``atc_tb_cover.cover_wide_reset_between_beats``
   * - Good pair with the reserved cycle or a gap between its beats
     - test_mixed_full_rate_l2, test_mixed_full_rate_l7,
       test_mixed_full_rate_l12, test_deny_above_permit_delete_reinsert and
       the wide command tests, whose search pools leave gaps
     - ``atc_tb_cover.cover_wide_pair_split``
   * - SEARCH_WIDE hit and miss, and the parity flag and a missing response
       on SEARCH_WIDE and on LOAD_KEY
     - hits and misses in most wide tests, the errors in
       test_wide_device_faults
     - ``atc_tb_cover.wide_search_cg.search_wide``,
       ``atc_tb_cover.wide_search_cg.load_key`` (a wrong tag counts as a
       missing response)
   * - EXTENSION cases of a wide INSERT and of a wide READ: a good pair,
       MISSING_EXTENSION, EXTENSION_MISMATCH and a fetch error on the
       EXTENSION entry. A lone EXTENSION: ORPHAN_EXTENSION, and FETCH_ERROR
       after a fetch error on the command before it
     - test_wide_extension_cases, and good pairs in every wide test
     - ``atc_tb_cover.extension_cg.insert``,
       ``atc_tb_cover.extension_cg.read``,
       ``atc_tb_cover.extension_cg.lone``
   * - Pair moves toward lower and toward higher slots
     - test_wide_moves_every_band, test_wide_device_faults, and toward
       higher slots in most wide tests
     - ``atc_tb_cover.pair_move_cg.direction``
   * - Device error on each write of a pair (tail data, tail mask, head data,
       head mask), in an INSERT and in a move
     - test_wide_device_errors (the mask writes of a move and the INSERT's
       head mask), test_wide_write_faults (the others)
     - ``atc_tb_cover.pair_write_error_cg.insert``,
       ``atc_tb_cover.pair_write_error_cg.move`` (the action write at the
       head is no device op, so no device error can meet it)
   * - Scrub repair of the head and of the tail of a live pair, and of a free
       pair
     - test_wide_scrub_repairs, and the live halves also in
       test_deny_above_permit_scrub_repair
     - ``atc_tb_cover.wide_repair_cg.live``,
       ``atc_tb_cover.wide_repair_cg.free``

   * - A search for used slots over a span that holds a kept slot
     - test_stray_slot_inside_acl_bands, test_stray_pair_inside_wide_bands
     - ``atc_tb_cover.cover_kept_slot_in_used_search``
   * - A hit outside the region's range and at a slot that the free map
       keeps, narrow and wide
     - test_stray_hit_narrow, test_stray_hit_wide, test_kept_bands
     - ``atc_tb_cover.cover_hit_outside_region_narrow``,
       ``atc_tb_cover.cover_hit_outside_region_wide``,
       ``atc_tb_cover.cover_hit_kept_slot_narrow``,
       ``atc_tb_cover.cover_hit_kept_slot_wide``
   * - A start-up slot handed to the free map, and a fourth pass the sweep
       could not follow. A slot that waits for the free map is tested only in
       the unit testbenches of the arbiter and the free map, since nothing
       else uses the free map during start-up
     - test_sweep_kept
     - ``atc_tb_cover.cover_sweep_slot_kept``,
       ``atc_tb_cover.cover_sweep_lost``
   * - Every region degraded and fail-closed during start-up after a lost
       sweep
     - test_sweep_cannot_follow_seventeen_slots,
       test_lost_sweep_closes_region_enabled_before_start,
       test_lost_sweep_closes_region_without_failed_slot
     - ``atc_tb_cover.cover_sweep_lost_degrades_every_region``
   * - A hit answered FAIL_CLOSED because the slot is the head of an INSERT
       whose WRITE_MASK_VALID failed, narrow and wide
     - test_insert_rollback_searches, test_wide_insert_head_rollback_searches
     - ``atc_tb_cover.cover_hit_marked_slot_narrow``,
       ``atc_tb_cover.cover_hit_marked_slot_wide`` (the free map does not
       keep the slot)
   * - A read-back that shows the rule after a failed WRITE_MASK_VALID
     - test_insert_readback_keeps_rule
     - ``atc_tb_cover.cover_mark_settled_by_read_back``
   * - A rolled-back INSERT's head slot still marked when a later job starts
       on it
     - test_insert_rollback_searches
     - ``atc_tb_cover.cover_mark_cleared_by_later_job``
   * - A kept slot counted in no region after start-up
     - test_ninth_stray_slot_kept_refuses_enables
     - ``atc_tb_cover.cover_stray_lost_after_start``
   * - A region disabled in a command's entry cycle, and an enable refused
       during start-up
     - test_disable_race, test_sweep_kept_slot_held
     - ``atc_tb_cover.cover_disable_in_entry_cycle``,
       ``atc_tb_cover.cover_enable_refused_in_start_up``

Not covered yet
---------------

These are not covered by a top-level test:

- TRIE_FULL by node count. 8,192 trie nodes hold any 4,096 route rules, so a
  route region fills before the trie does, and TRIE_FULL is reached only
  through a free list set aside after an uncorrectable word.
- The trie's hold at 128 waiting ECC events, which only the trie unit
  testbench reaches.
- Review case R12 (CI run time and formal depth) is a run, not a test of
  this plan.
- The exact cycles that the specification gives inside the block: a
  counter event or a dropped fault record in the cycle of a clearing write
  or the cycle before it, the FENCE and MODIFY_ACTION holds counted from
  entry to the execute stage, and the update command's wait of at most 31
  cycles for the bus. The ports show only a window of a few cycles around
  each of them.
- An uncorrectable trie node word ranked ahead of DUPLICATE_PREFIX, and a
  band table word met at commit completing with the outcome of the device
  writes, because the top level cannot tell which word of the walk a
  command reads first.
- A reset of the block alone after QUIESCE and IDLE, because the testbench
  resets host memory with the block.

Known weakness
--------------

The version window of a command can only be bounded by what is seen at the
ports. Its start is the fetch of its descriptor or, in the second half of
test_modify_action_own_searches, the response to the command before it. In
the block as built, a MODIFY_ACTION enters the execute stage about 16 cycles
after its descriptor arrives and 35 to 50 cycles after the previous command's
device response. A block that wrote the action too early (the failing case of
review case R1, at entry plus 3 instead of entry plus ``DEVICE_LATENCY_MAX +
6``) would show the new action about 15 cycles early, still after both bounds.
So these tests would not catch that fault. A checker assertion on the action
write against the execute-stage entry covers it inside the block.

Status
------

Results of the runs, and the tests kept as known issues, are recorded in the
README. To check that the checks can fail, copies of the command-path tests
and the model were run with single faults of their own: longest match turned
into shortest, a command window closed at either end, a wrong READ priority,
an illegal ring index expected to be accepted, and DEVICE_LATENCY writable
after START. Each one failed the tests it concerns. For the double-slot
tests, three such runs are recorded: test_wide_invalidate_fails_four_times
with the degraded region left out of the model's expectations failed on
fail-closed results, test_insert_stuck_target with the stuck slot left out of
the model failed on USED and on the disable answer, and the testbench of
``make gate-xreset``, run on the RTL with a wrong expected latency, status,
tag, slot, action or completion index, failed each time. No such run is recorded for the other tests
added since release 1.0.

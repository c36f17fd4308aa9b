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

``make test-model`` runs the model's self-tests with pytest. ``make
top-test_commands`` runs the command-path tests and ``make top-test_lookup``
the lookup-path tests. To run one test alone, call the runner directly, for
example::

   python3 dv/run_cocotb.py --module test_commands --testcase test_handle_region

Every top-level test uses a fixed seed, sets the testbench's cycle watchdog
when it starts, logs each step, and fails on the first run of mismatches with
all of them listed in the log.

Reference model
---------------

The model in ``dv/model`` holds the region registers, the rules by handle
and the slot each rule was reported at. From these it gives:

- For a lookup, the set of acceptable answers (hit, action, status and slot).
  The status is selected in the specification's order: no table, key parity,
  fail-closed, device error, flush, ECC, hit, miss. A route region answers
  with the longest matching prefix. An ACL region answers with the matching
  rule of best priority, and any of several tied rules is accepted.
- For a command, the set of acceptable completion reasons, in the
  specification's check order. NO_PLACEMENT is accepted only when the legal
  window holds no free slot, which the model computes from the slots
  reported in earlier completions. TRIE_FULL is accepted only once the route
  rules could have used up the node pool. The model checks every other field
  of the completion: index, opcode, handle, slot, zero moves, and the rule
  returned by READ.
- For an INSERT, the slot the block chose is checked to lie in the region, to
  be free, and to keep the order rules: below every ancestor and above every
  descendant in a route region, and between the priority bands in an ACL
  region.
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

After each step the tests also dump the device and compare every slot with
the model: a rule's slot holds exactly its data and mask words and is valid,
and every other slot is invalid.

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
   * - test_region_full_and_no_placement
     - REGION_FULL, and NO_PLACEMENT in ACL and route windows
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
       priority first. The rest go in out of order. The block has no moves
       yet, so any of those whose legal window is full completes
       NO_PLACEMENT, which the model confirms.
     - 1, 2, 3, 5
     -
   * - test_reason_codes_change_nothing
     - Every rejection reachable from the ports, each from a descriptor that
       breaks exactly one rule: RESERVED_BITS (every reserved field and every
       field an opcode does not use), UNKNOWN_OPCODE, TABLE_INVALID (table 8
       and above, disabled and never configured regions), HANDLE_RANGE,
       UNKNOWN_HANDLE, DUPLICATE_HANDLE (also across tables), PREFIX_TOO_LONG,
       MASK_NONCONTIG, KEY_OUTSIDE_MASK, DUPLICATE_PREFIX, REGION_FULL,
       UNSUPPORTED (FLUSH_REGION), and NO_PLACEMENT in a four-slot route
       region driven until a window is closed. Searches, READ of every handle
       and the device contents show no change.
     - 1, 5
     -
   * - test_region_degraded_refuses_commands
     - A DELETE whose INVALIDATE fails four times (device fault injection,
       op not performed) completes DEVICE_ERROR with the rule kept. The region
       reads DEGRADED and FAIL_CLOSED, an INVALIDATE_FAILED fault is queued,
       its searches answer FAIL_CLOSED, INSERT, DELETE and MODIFY_ACTION are
       refused with REGION_DEGRADED ahead of later checks, FLUSH_REGION may
       complete REGION_DEGRADED or UNSUPPORTED while flush is not built, READ
       still works, the region cannot be disabled, and an ACL region
       goes on normally.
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
Invariant 3 is checked only through search results and the device dumps
between steps, since the environment does not check device contents on every
cycle. Invariant 4 is checked through search results only: a slot reused too
early would show as a wrong action.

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
       Counters and records exact.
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

Design review cases
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Covered by
   * - R1 MODIFY_ACTION seen too early
     - test_modify_action_own_searches, with the weakness described below
   * - R2 scrub flags a freshly written slot
     - not built (scrub)
   * - R3 scrub write-back undoes a newer write
     - not built (scrub)
   * - R4 power-up RAM contents
     - not in this plan (a random initial state run)
   * - R5 ring index rules
     - test_ring_index_rules
   * - R6 device error with uncertain outcome
     - test_region_degraded_refuses_commands, and the device error tests for
       the writes of an insert and INVALIDATE retries
   * - R7 AXI transactions in flight at reset
     - test_reset_under_traffic (lookup-path tests)
   * - R8 region disabled with a command past the syntax check
     - test_region_disable_with_queued_commands
   * - R9 scrub repair fails open
     - not built (scrub)
   * - R10 insert budget
     - not built (moves); no performance test yet
   * - R11 move list size
     - not built (moves)
   * - R12 CI run time and formal depth
     - not in this plan
   * - R13 ECC walk of every RAM
     - not built (scrub)

Lookup-path tests
-----------------

``dv/tests/test_lookup.py`` holds the lookup-path tests: full-rate searches,
latency at L = 2, 7 and 12 under inserts and deletes, key parity, no table,
device parity, missing, wrong-tag and extra responses, array parity on a hit,
fail-closed after four failed INVALIDATEs, and reset under traffic (R7). They
use the same model and checker.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
   * - Every opcode
     - INSERT, DELETE and READ in every test, MODIFY_ACTION in
       test_modify_action_own_searches, FENCE in test_read_and_fence and
       test_ring_index_rules, FLUSH_REGION (UNSUPPORTED) in
       test_reason_codes_change_nothing
   * - Every reason code
     - test_reason_codes_change_nothing, test_handle_region,
       test_fetch_error_slverr_decerr, test_region_degraded_refuses_commands.
       Not reached: TRIE_FULL and ECC_ERROR (see below)
   * - Every result status
     - OK, KEY_PARITY and NO_TABLE in every command test's pool, FAIL_CLOSED
       in test_region_degraded_refuses_commands, the others in the
       lookup-path tests
   * - Route prefix lengths /0, /1 to /32, and up to /128
     - test_route_ipv4_insert_delete, test_route_ipv6_insert_delete
   * - ACL tie answered by either rule
     - test_acl_insert_delete, test_modify_action_own_searches
   * - Search on the key of the running command, every cycle
     - the first twelve commands of each insert and delete phase,
       test_delete_ancestor_then_reinsert, test_modify_action_own_searches
   * - Completion ring full, execute stage held
     - test_completion_ring_full_slow_host, test_region_disable_with_queued_commands,
       test_ring_index_rules
   * - Ring wrap at 16, 32 and 64 entries
     - test_ring_index_rules
   * - Fetch error on first beat, last beat, all beats; SLVERR and DECERR
     - test_fetch_error_slverr_decerr
   * - Backpressure on every AXI channel
     - test_axi_backpressure_all_channels

Not covered yet
---------------

The following are not built in the block yet, so no test covers them:

- Moves (the planner and shuffler moves). NO_PLACEMENT stands in. The
  requirement's corner cases of a /0 to /32 chain shifted into the only free
  slot and a search for the key being moved on every cycle of the move, and
  review cases R10 (insert rate, 90% full) and R11 (ACL insert through every
  band) wait for it.
- FLUSH_REGION (completes UNSUPPORTED). The flush override status path is in
  the model but not exercised. When it is built, its tests must cover review
  cases S5 (a move whose source INVALIDATE failed four times leaves a valid
  slot that the free map calls free: the flush must invalidate every slot of
  the range and clear DEGRADED only on clean responses) and S6 (an
  uncorrectable handle map, trie or band word in the region: after the flush
  the ECC walk must find no error and no region may be degraded again).
- The scrub, with review cases R2, R3, R9 and R13, and the scrub side of S3 (a
  slot whose stored parity bit alone is flipped reads back with the parity
  flag and must be repaired within one pass).

These are reachable but not yet covered by a command-path test:

- TRIE_FULL needs more than 4,090 route rules.
- ECC_ERROR needs an uncorrectable error in a shadow RAM, which no port can
  inject.
- A read-back after a failed WRITE_MASK_VALID that finds the slot valid with a
  wrong mask, which needs a device fault that corrupts the written mask.
- Review case R4 (random initial state) and R12 (CI run time) are runs, not
  tests of this plan.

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

The model's self-tests pass (``make test-model``: 10 passed). ``make
top-test_commands`` runs all 17 command-path tests on the block, and all
pass with 0 mismatches, at about 50 seconds of wall time. To check that the
checks can fail, copies of the tests and model were run with single faults of
their own: longest match turned into shortest, a command window closed at
either end, a wrong READ priority, an illegal ring index expected to be
accepted, and DEVICE_LATENCY writable after START. Each one failed the tests
it concerns. The lookup-path tests were not run for this plan.

Astypalea-TCAM interface specification
======================================

Astypalea-TCAM sits between a packet processor, a host CPU and one external
4,096-entry, 144-bit TCAM device. It turns lookup requests into device searches
at a fixed latency, and it executes host commands that insert, delete and
change rules while those searches go on. An ACL region can also hold 280-bit
rules for IPv6, each in an aligned pair of device slots. Lookups name a
table, and a table map names the region that each table searches, so you can
build a new version of a table in a spare region and switch the table over to
it in one step with a SWAP command (see Atomic batches). This document
specifies everything you can see at the block's ports and registers. Where it
and any other document disagree, this one decides.

Clocking and parameters
-----------------------

The block runs on one clock, ``clk``, at 64 MHz. The same clock runs the TCAM
bus. There is one synchronous, active-low reset, ``rst_n``. There are no clock
crossings.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Value
     - Meaning
   * - ``SLOT_COUNT``
     - 4096
     - TCAM slots
   * - ``KEY_WIDTH``
     - 140
     - Lookup key bits
   * - ``SLOT_PERIOD``
     - 16
     - Bus cycles per schedule period
   * - ``DEVICE_LATENCY_MAX``
     - 12
     - Largest device latency the block supports

The TCAM word is 144 bits: ``{1'b0, region[2:0], key[139:0]}``. Bit 143 is
reserved and always compared. It is 0 in every word except the tail half of a
wide rule (see TCAM bus). The words of region ``r`` carry ``r`` in their
region field, so a search only hits rules of the region it searches.

Ports
-----

.. list-table:: Clock, reset and interrupts
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 64 MHz clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``irq_completion``
     - out
     - 1
     - Level, ``IRQ_STATUS.COMPLETION & IRQ_ENABLE.COMPLETION``
   * - ``irq_fault``
     - out
     - 1
     - Level, ``IRQ_STATUS.FAULT & IRQ_ENABLE.FAULT``

The CSR port ``s_axil_*`` is an AXI4-Lite subordinate with a 12-bit byte
address and 32-bit data (``awaddr``, ``awprot``, ``wdata``, ``wstrb``,
``bresp``, ``araddr``, ``arprot``, ``rdata``, ``rresp`` with their valid and
ready signals). The block takes one read and one write at a time. Byte strobes
are ignored, so every write writes the whole register.

The host memory port ``m_axi_*`` is an AXI4 manager with 64-bit data, a 64-bit
address and a one-bit ID that is always 0. Every burst is eight beats of eight
bytes (``len`` 7, ``size`` 3, ``burst`` INCR, all strobes set), so one burst
moves one 64-byte descriptor or completion. ``lock``, ``cache``, ``prot`` and
``qos`` are driven with zero.

.. list-table:: Lookup request and result
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``lookup_valid``
     - in
     - 1
     - Request valid
   * - ``lookup_ready``
     - out
     - 1
     - Request taken when valid and ready are both high
   * - ``lookup_more``
     - in
     - 1
     - High on the first beat of a wide request, low on every other beat
   * - ``lookup_key``
     - in
     - 140
     - Search key, or one half of a wide key
   * - ``lookup_table``
     - in
     - 3
     - Table id, which the table map turns into a region
   * - ``lookup_parity``
     - in
     - 1
     - Even parity: ``^{lookup_key, lookup_table, lookup_parity}`` is 0
   * - ``lookup_tag``
     - in
     - 16
     - Returned with the result
   * - ``result_valid``
     - out
     - 1
     - Result present for one cycle. There is no ready.
   * - ``result_hit``
     - out
     - 1
     - A rule matched
   * - ``result_slot``
     - out
     - 12
     - Slot of the matching rule (the head slot of a wide rule), 0 without a
       hit
   * - ``result_action``
     - out
     - 32
     - Action
   * - ``result_tag``
     - out
     - 16
     - Tag of the request
   * - ``result_status``
     - out
     - 3
     - See the status table

.. list-table:: TCAM bus
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``tcam_cmd_valid``
     - out
     - 1
     - Command in this cycle
   * - ``tcam_cmd_op``
     - out
     - 3
     - Op code
   * - ``tcam_cmd_index``
     - out
     - 12
     - Slot
   * - ``tcam_cmd_tag``
     - out
     - 5
     - Tag, echoed in the response
   * - ``tcam_cmd_data``
     - out
     - 144
     - Search word, data word or mask word
   * - ``tcam_cmd_word_sel``
     - out
     - 1
     - READ only: 0 data word, 1 mask word
   * - ``tcam_cmd_parity``
     - out
     - 1
     - ``^{op, index, data}``, even
   * - ``tcam_rsp_valid``
     - in
     - 1
     - Response in this cycle
   * - ``tcam_rsp_tag``
     - in
     - 5
     - Tag of the command answered
   * - ``tcam_rsp_hit``
     - in
     - 1
     - SEARCH: a valid entry matched
   * - ``tcam_rsp_index``
     - in
     - 12
     - SEARCH: lowest matching slot
   * - ``tcam_rsp_data``
     - in
     - 144
     - READ: the selected word
   * - ``tcam_rsp_entry_valid``
     - in
     - 1
     - READ: the slot's valid bit
   * - ``tcam_rsp_parity_error``
     - in
     - 1
     - Command parity or array parity error

Reset and start-up
------------------

While ``rst_n`` is low every valid and ready output is low and both interrupt
outputs are low. No port accepts a transfer while the logic behind it is in
reset. The TCAM device is not reset with the block, and its contents are
unknown afterwards.

``rst_n`` is also the reset of the AXI side. AXI gives no way to abandon a
burst in flight, so the host memory and interconnect must be reset with the
block (a shared ARESETn). If you must reset the block alone, first set
``CTRL.QUIESCE`` and wait for ``STATUS.IDLE``. No new AXI transaction starts
then, and idle means none is outstanding.

After reset:

#. The block clears its internal memories at once. Every word of the shadow
   entries, action bank, handle map, trie nodes and band table is written with
   a valid zero codeword, so random power-up contents never show up as ECC
   errors. The trie nodes are threaded onto the free list. This takes 8,192
   cycles.
#. Software writes ``DEVICE_LATENCY`` with the device's latency L, then writes
   ``CTRL.START``. The latency cannot be changed after START (the write answers
   SLVERR), because results already in flight would collide.
#. From reset until ``DEVICE_LATENCY_MAX + 2`` cycles after START the block
   discards every device response without counting or reporting it, because
   stale responses from before the reset may still arrive. It then invalidates
   every device slot, one INVALIDATE per cycle.
   A pass that meets any response error or missing response is repeated, up
   to four passes in all. After four passes with errors, fault
   ``INIT_SWEEP_ERROR`` is queued and ``STATUS.INIT_ERROR`` is set. The block
   still finishes start-up. A slot whose INVALIDATE failed in every pass
   may still be valid, so it is then kept as used, as a slot whose repair
   INVALIDATE failed four times is (see Scrub): in the USED of the enabled
   region that holds it, or else as a stray slot. A slot with one clean
   INVALIDATE in any pass is invalid and is not kept. The block follows up
   to sixteen such slots from pass to pass. A pass that fails on more slots
   than it follows (the first pass, or one after a pass that did) makes it
   follow that pass's failed slots instead, so a slot is kept when it failed
   in every pass since the last such pass. When the fourth pass fails on
   more than sixteen slots that it follows, every later region enable
   answers SLVERR until reset, because the block cannot tell which slots
   are still valid. For the same reason every region, enabled or not, is
   then marked degraded and fail-closed, so a region enabled before START
   takes no command but READ and FLUSH_REGION until a FLUSH_REGION has
   invalidated its slots. Region enables and disables answer SLVERR from START
   until ``STATUS.INIT_DONE`` (see Registers).
#. ``STATUS.INIT_DONE`` rises when both sweeps have ended. Until then
   ``lookup_ready`` is low and no descriptor is fetched.

The CSRs answer from the first cycle after reset. The rings restart only when
software enables them again. Reset also sets the table map to the identity and
clears every region's batch-error flag.

Tables and regions
------------------

The packet processor names a table (``lookup_table``) in every lookup. The
table map turns the table into one of the eight regions, and that region is
searched. Everything else names regions: the table field of a command
descriptor, the region registers, the region field of every TCAM word and of
every fault record. A command therefore always works on the region that its
table field names, whichever table currently searches that region.

The map has eight entries, one per table, and entry ``t`` holds the region
that table ``t`` searches. It is always a permutation of the eight regions, so
every region is reached by exactly one table. After reset the map is the
identity (table ``t`` searches region ``t``), and the block then behaves as
if there were no map. You can read the map in ``TABLE_MAP``. Only a SWAP
command changes it, and it changes all eight entries at once.

The first cycle in which a lookup uses a SWAP's new map is that SWAP's swap
point. A lookup taken in that cycle or later uses the new map, and one taken
earlier uses the old map. A wide lookup is taken when its second beat is
taken (see Wide requests). The swap point is one point in search order for
every table at once, so a SWAP that changes several tables changes them
together.

Atomicity is per search. The block does not know which searches belong to one
packet. When one SWAP replaces a route table and an ACL table, a packet whose
route search is taken one cycle before the swap point and whose ACL search is
taken one cycle after it is routed by the old route table and filtered by the
new ACL table. If you need one policy for every packet, order your swaps so
that every pair of tables that can be live together is acceptable.

Lookups
-------

Schedule
~~~~~~~~

A free-running slot counter numbers bus cycles modulo ``SLOT_PERIOD``. The last
cycle of each period is reserved for updates. ``lookup_ready`` is low in
exactly the cycle whose accepted request would land on the reserved bus cycle,
so after start-up it is high on 15 of every 16 cycles. It never depends on
update, scrub or host traffic.

Every beat taken is one request for the schedule, and a wide request takes two
beats. The block therefore takes 60 million narrow requests per second, or at
most 30 million wide ones, or any mix that adds up to 60 million beats. Two
10GbE ports of minimum-size IPv6 packets, each with one narrow and one wide
search, need three beats per packet, about 89 million beats per second. That
traffic cannot be carried at line rate by one device, and needs the second
TCAM device of the requirements' later work.

Latency
~~~~~~~

A request taken in cycle 0 is on the TCAM bus as a SEARCH in cycle 1, and its
result is on the result port in cycle ``L + 4``, where L is
``DEVICE_LATENCY``. The latency is the same for every outcome, errors
included, and results leave in request order. The requirement's limit is
``L + 6``.

.. list-table:: Lookup pipeline
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - Request taken. Parity check and region look-up
   * - 1
     - SEARCH on the TCAM bus
   * - 1 + L
     - Device response
   * - 2 + L
     - Response registered, action bank read at the response index for a hit
       whose result takes the rule's action (see Results)
   * - 3 + L
     - ECC correction and result selection
   * - 4 + L
     - Result on the port

Results
~~~~~~~

The region of a request is the table map's entry for its table in the cycle
in which the block takes the request. The block samples that region's enable,
type, fail-closed and flush override bits in the same cycle. The default, fail
and global fail actions are read when the result is selected, in cycle
``L + 3``. The first row of this table
that applies gives the result.

.. list-table:: Result selection
   :header-rows: 1

   * - Condition
     - hit
     - action
     - status
   * - Region of the table not enabled
     - 0
     - ``GLOBAL_FAIL_ACTION``
     - NO_TABLE
   * - Bad key parity
     - 0
     - region fail action
     - KEY_PARITY
   * - Region fail-closed (``REGION_STATUS.FAIL_CLOSED`` or a scrub repair in
       progress)
     - 0
     - region fail action
     - FAIL_CLOSED
   * - Device parity error, missing response or wrong tag on the search
     - 0
     - region fail action
     - DEVICE_ERROR
   * - Region flush in progress
     - 0
     - region default action
     - OK
   * - Hit at a slot outside the region's slot range, or at a stray slot or
       a slot kept by the start-up sweep (see Scrub), also once a region is
       enabled over it, or at the head slot of an INSERT whose
       WRITE_MASK_VALID failed (see Device errors during execution)
     - 0
     - region fail action
     - FAIL_CLOSED
   * - Hit, action word uncorrectable
     - 0
     - region fail action
     - ECC
   * - Hit
     - 1
     - the rule's action
     - OK
   * - Miss
     - 0
     - region default action
     - OK

``result_slot`` is the slot of the matched rule with a hit and 0 otherwise.
The slot is where the rule was when it was searched, so the same rule can show
in different slots over time. Compare results by hit and action. A request
with bad parity or no table still takes its bus cycle, and its response is
ignored. An uncorrectable action word also marks the region degraded and
queues fault ``ECC_ACTION``. A hit that an earlier row of the table decides
does not read the action bank, so its word is neither counted nor reported.
The one exception is a hit at a stray or start-up slot, or at a marked head
slot, inside the region's range, whose word is read before the slot is known
to be kept or marked. A bit error in it counts
in ECC_CORRECTED or ECC_UNCORRECTABLE, but it is not reported, does not count
in ACTION_ECC and does not degrade the region. A hit counts as inside the
range only when it lies in ``[base, base + size)`` both in cycle ``L + 2``,
when the device answers (with ``base + size`` as it stood a cycle earlier),
and in cycle ``L + 3``, with the actions. For a wide
search the slot tested is the head of the pair.

.. list-table:: Result status codes
   :header-rows: 1

   * - Code
     - Name
   * - 0
     - OK
   * - 1
     - KEY_PARITY
   * - 2
     - DEVICE_ERROR
   * - 3
     - NO_TABLE
   * - 4
     - ECC
   * - 5
     - FAIL_CLOSED
   * - 6
     - FRAMING (wide requests only, see below)

The fail action of an ACL region is its configured deny action, and of a route
region its punt-to-CPU action. Both are simply the region's
``REGION_FAIL_ACTION``.

Wide requests
~~~~~~~~~~~~~

A region of type ACL_WIDE (``REGION_CFG`` with ACL and WIDE set) holds rules
with a 280-bit key. You search it with a wide request, which is two beats on
the lookup port with the same table and tag.

.. list-table:: Beats of a wide request
   :header-rows: 1

   * - Beat
     - ``lookup_more``
     - ``lookup_key``
   * - First
     - 1
     - key[279:140]
   * - Second
     - 0
     - key[139:0]

Each beat carries its own parity bit, computed over its own key half and the
table as for a narrow request (``lookup_more`` is not covered). The beats need
not be taken in adjacent cycles. The cycle with ``lookup_ready`` low, or any
gap in ``lookup_valid``, may fall between them, and the block waits for the
second beat without a time limit. A source that keeps ``lookup_more`` low only
ever makes narrow requests.

The block issues LOAD_KEY with the first half in the cycle after the first
beat, and SEARCH_WIDE with the second half in the cycle after the second beat.
The device compares the whole key at the SEARCH_WIDE, whatever the bus carried
between the two beats, so a wide search sees exactly one table. A wide search
is taken when its second beat is taken. Wherever this document speaks of the
cycle in which a search is taken, for a wide search it means that cycle. This
holds for the sampling of the region's enable, type and override bits, for
the quarantine of freed slots, for the MODIFY_ACTION hold, for FENCE and for
the ordering rules under Execution and ordering.

It holds for the table map too. The region of a wide search is the map entry
of its table in the cycle in which the second beat is taken. That region goes
into the SEARCH_WIDE word, and its enable, type, actions and override bits
are used. The LOAD_KEY word carries the map entry of the first beat's table
in the cycle in which the first beat was taken, and the device ignores that
field (see TCAM bus). So when a swap point falls between the two beats, both
halves of the key are compared in the region of the new map.

.. list-table:: Wide lookup pipeline
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - First beat taken and held
   * - 1
     - LOAD_KEY on the TCAM bus
   * - k (1 or later)
     - Second beat taken. Pairing checked, region sampled
   * - k + 1
     - SEARCH_WIDE on the TCAM bus
   * - k + 1 + L
     - Device response
   * - k + 2 + L
     - Action bank read at the head slot
   * - k + 3 + L
     - ECC correction and result selection
   * - k + 4 + L
     - Result on the port

The result leaves ``L + 4`` cycles after the second beat, like a narrow
result. Counted from the first beat, that is ``L + 5`` when the beats are
taken back to back, ``L + 6`` when the cycle with ``lookup_ready`` low falls
between them, and more when you leave a gap.

Pairing
^^^^^^^

The block holds a first beat until the next beat taken decides its fate.
Every beat is handled by this table, where "held" means that a first beat is
being held when the beat is taken.

.. list-table:: Pairing of beats
   :header-rows: 1

   * - ``lookup_more``
     - Held
     - The block
   * - 1
     - no
     - holds the beat and issues its LOAD_KEY in the next cycle, whatever its
       table
   * - 1
     - yes
     - ends the held beat with a FRAMING result, holds the new beat in its
       place and issues the new beat's LOAD_KEY
   * - 0
     - yes
     - completes the pair. A good pair issues SEARCH_WIDE in the next cycle.
       Any other pair gives a FRAMING result and issues no device op.
   * - 0
     - no
     - takes a narrow request, except that a beat whose region is enabled and
       ACL_WIDE gives a FRAMING result and issues no device op

A pair is good when both beats carry the same table and the same tag, and the
region that the map gives that table when the second beat is taken is enabled
and ACL_WIDE. The block compares the tables of the two beats, not their
regions. A wide table that a swap maps to a narrow region between the beats
therefore gives FRAMING, and a pair whose table searched a narrow region at
the first beat and searches an ACL_WIDE region at the second is good. A
pair that is not good gives one result only, so the first beat's tag gets no
result of its own. A bus cycle in which the block issues no op is offered to
updates and the scrub, as any cycle without a search is.

A reset drops a held beat without a result.

A FRAMING result leaves ``L + 4`` cycles after the beat that caused it. It
names the held beat (its table and tag) when a new first beat ended it, and
otherwise the second beat or the lone beat. It has hit 0, slot 0, status
FRAMING and the region's ``REGION_FAIL_ACTION`` when the named region is
enabled, or ``GLOBAL_FAIL_ACTION`` when it is not. The named region is the map
entry of the named beat's table in the cycle in which the causing beat is
taken, also when the named beat is a held first beat, and its enable is
sampled in that cycle. FRAMING comes before every other
status, so the parity of its beats does not matter. Each FRAMING result counts
SEARCHES and FRAMING, and queues one ``FRAMING`` fault record. It counts
nothing else, though a bus error on a LOAD_KEY that was issued for it is
counted and reported as under TCAM bus.

For example, if the second beat of request A is lost, you send A1, B1 and B2.
A1 is held and issues its LOAD_KEY, B1 ends it and is held in its place, and
B2 completes B. The port shows a FRAMING result with A's tag ``L + 4`` cycles
after B1, then B's result ``L + 4`` cycles after B2. A1 and B1 are never
searched as one key.

Results of a good pair
^^^^^^^^^^^^^^^^^^^^^^

A good pair gives one result, selected by the table under Results, in which:

- a key parity error is one on either beat or both,
- a device error is a parity flag, a missing response or a wrong tag on the
  LOAD_KEY or the SEARCH_WIDE (the first beat's errors are kept until the
  result),
- a hit returns the head slot ``2i`` of the matching pair as
  ``result_slot``, and the action is read from the action bank at that slot.

The region of a good pair is enabled by definition, so NO_TABLE is never
given. A request with bad parity queues one KEY_PARITY record whichever beat
was wrong, and a request with a device error queues one SEARCH_DEVICE_ERROR
record whose bits 16 and 17 gather the errors of both ops. Each SEARCH_WIDE
issued counts WIDE_SEARCHES, including one whose beats had bad parity.

TCAM bus
--------

The device executes one command per cycle in order, and answers every command
exactly L cycles later, echoing its tag. An entry matches a search word ``w``
when it is valid and ``((w ^ data) & mask) == 0``. A mask bit of 1 means
compare. SEARCH returns the lowest matching slot.

.. list-table:: Device operations
   :header-rows: 1

   * - Op
     - Code
     - Command carries
     - Response carries
   * - SEARCH
     - 0
     - search word
     - hit, index, parity error
   * - WRITE_DATA
     - 1
     - index, data word
     - parity error
   * - WRITE_MASK_VALID
     - 2
     - index, mask word. Sets the slot valid.
     - parity error
   * - READ
     - 3
     - index, word select
     - the selected word, the valid bit, parity error
   * - INVALIDATE
     - 4
     - index
     - parity error
   * - LOAD_KEY
     - 5
     - first half of a wide search word
     - parity error (hit 0)
   * - SEARCH_WIDE
     - 6
     - second half of a wide search word
     - hit, head index, parity error

The device has one wide-key register, used only by LOAD_KEY and SEARCH_WIDE.
LOAD_KEY loads the 140 key bits of its command word into the register,
replacing what it held, and ignores the word's region field and bit 143.
SEARCH_WIDE takes the region from its own command word for both halves. It
compares every aligned slot pair (2i, 2i + 1) whose two slots are both valid:
the head slot 2i against ``{1'b0, region, register}`` and the tail slot
2i + 1 against its command word ``{1'b1, region, key[139:0]}``, each under
its own mask. It returns hit and the lowest matching head slot 2i, and it
empties the register in every case. A LOAD_KEY with bad command parity leaves
the register empty, and a SEARCH_WIDE that finds the register empty answers with
the parity-error flag and no hit. No other op reads or changes the register.

The block writes and searches these words:

.. list-table:: Device words
   :header-rows: 1

   * - Word
     - Data or search word
     - Mask word
   * - Narrow rule, and SEARCH
     - ``{1'b0, region, key[139:0]}``
     - ``{4'b1111, mask[139:0]}``
   * - Head slot 2i of a wide rule, and LOAD_KEY
     - ``{1'b0, region, key[279:140]}``
     - ``{4'b1111, mask[279:140]}``
   * - Tail slot 2i + 1 of a wide rule, and SEARCH_WIDE
     - ``{1'b1, region, key[139:0]}``
     - ``{4'b1111, mask[139:0]}``

The region of a SEARCH or SEARCH_WIDE word is the region of its request (see
Results and Wide requests). The region field of a LOAD_KEY word is the map
entry of the first beat's table when that beat was taken, and it has no
effect.

Release 1.1 let the device keep the whole LOAD_KEY word and compare the head
against it, region field included. You must not use such a device with table
swaps. A swap point between the two beats makes it compare the head in the old
region and the tail in the new one, so a rule that both tables hold is
missed (see the table swap model under Execution and ordering).

Because bit 143 is always compared, a SEARCH never matches a tail slot, and a
SEARCH_WIDE never takes a narrow rule or a head as the tail of a pair. A valid
tail under an invalid head matches nothing.

The device must discard a command with bad command parity, change nothing, and
answer it with the parity-error flag. Array parity is reported only on SEARCH
(on the matching entry), on SEARCH_WIDE (on either slot of the returned pair)
and on READ. Writes, INVALIDATE and LOAD_KEY report command parity alone.

The block tags every command and keeps an expectation line of what it issued.
At the cycle a response is due:

- a response with the expected tag is matched to its command,
- no response, or one with another tag, is a missing response. The command's
  owner sees an error, fault ``MISSING_RSP`` or ``WRONG_TAG`` is queued and
  the counter of that name counts it,
- a response when none is due is an extra response. It is dropped, fault
  ``EXTRA_RSP`` is queued and counted.

A wrong-tag response is not also counted as extra. LOAD_KEY and SEARCH_WIDE
responses are matched in the same way as SEARCH responses.

Bus cycles go to searches first, and LOAD_KEY and SEARCH_WIDE count as
searches here. A search is never delayed. Update commands take the reserved
cycle and every cycle with no search. Scrub reads take what
is left, and the scrub is owed one read per four reserved cycles. Every scrub
read counts against that share, including reads in cycles that no update
wanted, and at most four reads of unused share are kept. While the scrub is
behind its share it can take a reserved cycle from a waiting update command,
but never two reserved cycles in a row. An update command offered after
start-up therefore waits at most 2 x ``SLOT_PERIOD`` - 1 cycles (31 cycles at a
period of 16) before it is taken, whatever the search and scrub load.

Host interface
--------------

Rings
~~~~~

Commands arrive on a command ring in host memory, and the block writes one
completion per command to a completion ring, in command order. Each ring has a
64-byte aligned base, a size of ``2^LOG2_SIZE`` entries (16 to 4,096) and a
producer and a consumer index. Indices count modulo twice the ring size, so a
full ring and an empty ring differ. Entry ``i`` sits at ``base + 64 * (i mod
size)``.

You own ``CMD_PROD`` and ``CPL_CONS``. The block owns ``CMD_CONS`` and
``CPL_PROD``. Enabling a ring resets both of its indices to 0. Base and size
can only be written while the ring is disabled. Disable and re-enable the
command ring only once every command fetched from it has completed
(``CMD_CONS`` equals ``CMD_PROD``), because the completions of older commands
would otherwise advance the new ring.

The block checks every index you write. An index of twice the ring size or
more is refused, and so is a write that breaks its rule:

- ``CMD_PROD``: the new number of pending entries, ``(new - CMD_CONS) mod
  2S``, must be at least the old number and at most S.
- ``CPL_CONS``: ``(new - old) mod 2S`` must be at most ``(CPL_PROD - old)
  mod 2S``.

A refused write answers SLVERR, keeps the old value, sets the error bit in
``ERR_STATUS``, queues a fault, counts ``INDEX_ILLEGAL`` and raises
``IRQ_STATUS.FAULT``. Fetching goes on from the old value. The fault record's
detail holds bits 15:0 of the refused write in bits 15:0 and the index kept in
bits 28:16.

Fetch and completion
~~~~~~~~~~~~~~~~~~~~

While the command ring is enabled, start-up is done, QUIESCE is clear and the
completion ring is not halted, the block fetches the descriptors between its
fetch pointer and ``CMD_PROD``, with up to four bursts in flight, in ring
order. A descriptor whose fetch returns SLVERR or DECERR on any beat completes
with reason FETCH_ERROR and changes nothing. The opcode and handle fields of
its completion carry no meaning. Fault ``FETCH_ERROR`` is queued and
``ERR_STATUS.FETCH_ERROR`` is set.

A descriptor burst ends at the beat with RLAST or at its eighth beat,
whichever comes first. A beat whose RID is not 0, an RLAST before the eighth
beat, or an eighth beat without RLAST makes that descriptor a fetch error,
exactly as SLVERR does. An R beat that arrives with no read outstanding is
dropped. It counts FETCH_ERRORS, queues fault ``FETCH_ERROR`` with detail bit
20 set and sets ``ERR_STATUS.FETCH_ERROR``, but no descriptor is charged with
it. The detail of a ``FETCH_ERROR`` record holds the command index in bits
15:0, the response in bits 17:16, a wrong ID in bit 18, an RLAST error in bit
19 and a stray beat in bit 20.

The completion writer writes a command's completion only when the completion
ring has room, ``(CPL_PROD - CPL_CONS) mod 2S < S``. When the ring is full it
stalls, and commands wait behind it. Nothing is dropped. Once the write's
response is OKAY, ``CPL_PROD`` and ``CMD_CONS`` advance by one and
``IRQ_STATUS.COMPLETION`` is set. So a command ring entry is free for reuse
once its completion is written. A completion write that returns an error halts
the completion ring: ``STATUS.CPL_HALTED`` and ``ERR_STATUS.CPL_WRITE_ERROR``
are set, fault ``CPL_WRITE_ERROR`` is queued, and no completion is written and
no descriptor fetched until you disable and re-enable the completion ring. The
refused completion is kept, and it is the first one written after the ring is
enabled again, at ``CPL_PROD`` as it is then, so no completion is lost. The
detail of a ``CPL_WRITE_ERROR`` record holds the completion ring index that
was written in bits 15:0 and the response in bits 17:16.

Descriptor
~~~~~~~~~~

A descriptor is 64 bytes, eight little-endian 64-bit words. Bits that no
field uses are reserved and must be zero. A field that the opcode does not use
is reserved for that opcode and must be zero too.

.. list-table:: Descriptor layout
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - opcode
   * - 0
     - 15:8
     - table (the region the command works on, see Tables and regions)
   * - 0
     - 31:16
     - handle
   * - 0
     - 39:32
     - priority (orders ACL rules, and a route region only keeps it for READ)
   * - 1
     - 31:0
     - action
   * - 2 to 4
     - key[63:0], key[127:64], key[139:128] in word 4 bits 11:0
     - key
   * - 5 to 7
     - the same layout
     - mask

.. list-table:: Opcodes and the fields they use
   :header-rows: 1

   * - Code
     - Command
     - Fields
     - Effect
   * - 1
     - INSERT
     - table, handle, priority, action, key, mask
     - Adds a rule under a new handle
   * - 2
     - DELETE
     - table, handle
     - Removes the rule named by the handle
   * - 3
     - MODIFY_ACTION
     - table, handle, action
     - Replaces the rule's action
   * - 4
     - READ
     - table, handle
     - Returns the rule
   * - 5
     - FLUSH_REGION
     - table
     - Removes every rule of the region and recovers a degraded region
   * - 6
     - FENCE
     - none
     - Completes once every earlier command has completed and every search
       taken before it started has returned
   * - 7
     - EXTENSION
     - table, handle, key, mask (INSERT only)
     - Carries the second half of a wide INSERT or READ (see Wide commands)
   * - 8
     - SWAP
     - word 1 only, laid out below
     - Replaces the table map if it still holds the expected map (see SWAP)

A SWAP uses only word 1, which holds three fields. Every other bit of the
descriptor is reserved and must be zero, the table, handle and priority
fields and the key and mask words included. In the two maps, entry ``t`` sits
in bits ``3t + 2 : 3t`` of the field, as in ``TABLE_MAP``.

.. list-table:: Word 1 of a SWAP
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 23:0
     - new map
     - The map to load, entry ``t`` naming the region of table ``t``
   * - 31:24
     - commit set
     - Bit ``t`` set for each table ``t`` whose new region must be checked
       (see SWAP)
   * - 55:32
     - expected map
     - The map that you expect to replace
   * - 63:56
     - reserved
     - Must be zero

Completion
~~~~~~~~~~

.. list-table:: Completion layout
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - command index (the ring index of the command, modulo 2S)
   * - 0
     - 23:16
     - opcode
   * - 0
     - 31:24
     - reason
   * - 0
     - 47:32
     - handle as given
   * - 0
     - 63:48
     - slot of the rule: where INSERT placed it, DELETE removed it from, or
       MODIFY_ACTION and READ found it, and 0 for other commands
   * - 1
     - 15:0
     - moves
   * - 1
     - 23:16
     - priority (READ)
   * - 1
     - 63:32
     - action (READ)
   * - 2 to 7
     - as in the descriptor
     - key and mask (READ)

All other bits are zero. A rejected command reports no slot.

The completion of a SWAP holds its command index, opcode 8 and its reason,
and every other field is zero, whatever the descriptor held. A SWAP whose
fetch failed completes as any entry with FETCH_ERROR does.

Reason codes
~~~~~~~~~~~~

A command is checked in two steps. Syntax checks run ahead of execution. State
checks run when the command enters the execute stage, against the table left
by the command before and the region registers as they are then. When several
rules are broken, the first in this table is reported. A rejected command
changes no rule, region register or table map entry. Its only mark, apart from
its completion, counters and fault records, is the batch-error flag of the
region it names (see Batch-error flags).

.. list-table:: Reason codes in check order
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0x0E
     - FETCH_ERROR
     - The descriptor fetch returned SLVERR or DECERR
   * - 0x11
     - ORPHAN_EXTENSION
     - An EXTENSION that does not follow a wide INSERT or READ
   * - 0x10
     - MISSING_EXTENSION
     - A wide INSERT or READ whose next ring entry is not an EXTENSION
   * - 0x12
     - EXTENSION_MISMATCH
     - A wide INSERT or READ and its EXTENSION name different tables or
       handles
   * - 0x02
     - UNKNOWN_OPCODE
     - Opcode not in the opcode table
   * - 0x01
     - RESERVED_BITS
     - A reserved bit, or a field the opcode does not use, is set
   * - 0x13
     - BAD_TABLE_MAP
     - SWAP: the new map is not a permutation of the eight regions
   * - 0x06
     - TABLE_INVALID
     - Table 8 or above
   * - 0x03
     - HANDLE_RANGE
     - Handle 4,096 or above
   * - 0x06
     - TABLE_INVALID
     - (state check) The region is not enabled, or an INSERT or READ was
       taken as wide and the region is not ACL_WIDE now, or the other way
       round. The enable is read again in the cycle after the command enters
       the execute stage. FENCE and SWAP name no table and are never refused
       here.
   * - 0x14
     - STALE_TABLE_MAP
     - (state check) SWAP: the table map differs from the expected map. An
       expected map that is not a permutation never equals the table map, so
       it gives this reason.
   * - 0x15
     - BATCH_FAILED
     - (state check) SWAP: for some table ``t`` of the commit set, with new
       region ``n`` and old region ``o`` (the new and the current map entries
       of ``t``), ``n`` is disabled or degraded or has its batch-error flag
       set, or ``o`` is enabled and ``n`` has another type than ``o`` (route,
       ACL or ACL_WIDE). This holds also when ``n`` equals ``o``.
   * - 0x0D
     - REGION_DEGRADED
     - The region is degraded (not for READ or FLUSH_REGION)
   * - 0x07
     - PREFIX_TOO_LONG
     - A key or mask bit at or above the region's key width is set
   * - 0x09
     - MASK_NONCONTIG
     - Route region: the mask is not contiguous from the top of the key width
   * - 0x08
     - KEY_OUTSIDE_MASK
     - A key bit is set where the mask is zero
   * - 0x04
     - UNKNOWN_HANDLE
     - DELETE, MODIFY_ACTION or READ of a handle with no rule
   * - 0x05
     - DUPLICATE_HANDLE
     - INSERT under a handle that has a rule
   * - 0x0F
     - HANDLE_REGION
     - DELETE, MODIFY_ACTION or READ of a handle whose rule lies outside the
       slot range of the descriptor's table
   * - 0x0B
     - REGION_FULL
     - INSERT into a region whose used count equals its size, or into an
       ACL_WIDE region with no aligned pair of free slots
   * - 0x0C
     - TRIE_FULL
     - Route INSERT with fewer than two free trie nodes
   * - 0x0A
     - DUPLICATE_PREFIX
     - Route INSERT of a prefix the region already holds

Two more codes report a failure during execution rather than a rejection.

.. list-table:: Failure codes
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0x20
     - DEVICE_ERROR
     - A device command failed. What the command had done is undone or kept as
       described under device errors.
   * - 0x21
     - ECC_ERROR
     - An uncorrectable shadow entry, handle map, trie node or band table word
       was met before the command's own rule was written or removed, and the
       rule table is unchanged. Moves of an INSERT finished before that point
       stay, and ``moves`` counts them.

An uncorrectable word met while a command is checked or planned gives
ECC_ERROR in check order: a handle map word after KEY_OUTSIDE_MASK and ahead of
UNKNOWN_HANDLE, and a trie node word of a route INSERT's walk ahead of
DUPLICATE_PREFIX.

Keys and masks
~~~~~~~~~~~~~~

A region's rules use the low ``KEY_WIDTH`` bits of the 140-bit key (call it
KW). In a route region KW is at most 128, the mask holds ones in bits
``[KW-1 : KW-len]`` and zeros elsewhere, and len, from 0 to KW, is the prefix
length. An IPv4 route region has KW 32, and an IPv6 one KW 128. In an ACL
region the mask is free. In both, a key bit under a zero mask bit is refused,
so host bits past the prefix length are refused. Two route rules with the same
length and prefix bits are duplicates. ACL regions accept equal rules.

In an ACL_WIDE region the key and mask are 280 bits, and KW can be up to 280.
Bits 279:140 come from the INSERT and bits 139:0 from its EXTENSION.
PREFIX_TOO_LONG is given for a key or mask bit at or above KW of the 280-bit
key, and KEY_OUTSIDE_MASK for a key bit under a zero mask bit in either half.

Wide commands
~~~~~~~~~~~~~

An INSERT or READ whose table names a region with ACL and WIDE set in
``REGION_CFG`` is a wide command and takes two consecutive ring entries, the
command and then an EXTENSION with the same table and handle. The syntax
check decides this from ``REGION_CFG`` as it is in the cycle in which it takes
the command, whether or not the region is enabled. DELETE, MODIFY_ACTION and
FLUSH_REGION of a wide region take one entry each, as in any region, and FENCE
is unchanged.

.. list-table:: Fields of a wide command
   :header-rows: 1

   * - Field
     - INSERT
     - Its EXTENSION
     - READ
     - Its EXTENSION
   * - opcode
     - 1
     - 7
     - 4
     - 7
   * - table, handle
     - the rule's
     - the same
     - the rule's
     - the same
   * - priority, action
     - the rule's
     - reserved
     - reserved
     - reserved
   * - key, mask
     - key[279:140], mask[279:140]
     - key[139:0], mask[139:0]
     - reserved
     - reserved

The command waits in the syntax check until the next ring entry has been
posted and fetched, however long that takes and across a ring wrap. The two
entries are then decided in this order:

#. The next entry's fetch failed: both complete FETCH_ERROR, whatever that
   entry held.
#. The next entry's opcode is not 7: the command alone completes
   MISSING_EXTENSION, and the next entry is then checked and executed on its
   own.
#. The EXTENSION names another table or handle: both complete
   EXTENSION_MISMATCH.
#. Otherwise the two entries are checked as one rule, in the order of the
   reason table from RESERVED_BITS on, and both take the one reason. A
   reserved bit set in either entry gives RESERVED_BITS.

An EXTENSION that does not follow a wide INSERT or READ completes
ORPHAN_EXTENSION alone, whatever its fields hold. The exception is an
EXTENSION that follows an entry whose fetch failed, which completes
FETCH_ERROR alone, because the block cannot tell what the failed entry was.
An entry whose own fetch failed is never taken as a wide command. It
completes FETCH_ERROR alone, and the entry after it is checked on its own.

The syntax check takes the ring entries in ring order. Besides the command in
the execute stage, it holds at most two commands, the one it is checking and
one that waits for the execute stage, and a wide command holds one place
together with its EXTENSION. A command is taken in the first cycle in which
all of these hold:

- the beat that ended its fetch (see Fetch and completion) came two or more
  cycles before,
- every earlier entry has been taken,
- the command two places ahead of it has entered the execute stage, or
  enters it in this cycle.

An EXTENSION is taken in the cycle in which its command passes on to wait for
the execute stage. So a command right behind the one in the execute stage is
taken in the second cycle after its fetch ends, and one that is fetched while
two commands wait ahead of it is taken when the first of them enters the
execute stage. A region's type can only change while the region is disabled.
A command posted after such a change has been answered is taken under the new
type, and a command posted before it may have been taken under either. An
INSERT or READ taken under a type that its region no longer has when it enters
the execute stage completes TABLE_INVALID, together with its EXTENSION when it
was taken as wide.

Each ring entry gets its own completion, in ring order, so the completion ring
stays one for one with the command ring. The command's completion is filled
as for any command, and for a wide READ it holds the priority, the action,
key[279:140] and mask[279:140]. The EXTENSION's completion holds its own ring
index, opcode 7, and the same reason, handle, slot and moves as its command.
For a wide READ it also holds key[139:0] and mask[139:0] in the key and mask
fields, with priority and action 0. The slot of a wide rule is always its head
slot. A lone EXTENSION's completion holds its own index, opcode 7, its reason
and the handle it names, with slot and moves 0.

A wide rule counts two slots in ``REGION_STATUS.USED``. DELETE and
MODIFY_ACTION of a wide rule are checked and executed like those of a narrow
one, by the handle, which names the head slot.

Placement
~~~~~~~~~

The device returns the lowest matching slot, so the block keeps these orders:

- In a route region every valid prefix sits at a lower slot than all of its
  valid ancestors.
- In an ACL region valid rules are in priority order (priority 0 first).
  Rules of equal priority are in any order.

A new route prefix goes to a free slot above every existing longer prefix
under it and below its nearest existing ancestor, preferring higher slots for
shorter prefixes. A new ACL rule goes to a free slot after every rule of
higher priority and before every rule of lower priority. Which free slot is
picked is the block's choice. Freed slots are reused only after their
quarantine, and a slot in quarantine counts as free for placement: the block
waits for its release before it writes the slot.

When the legal window holds no free slot, the block moves rules to open one.
It never refuses an insert for lack of a slot while the region has a free slot
anywhere. REGION_FULL is given only when every slot of the region is used.

- Route region: only rules on the new prefix's chain move. Upward, the
  ancestors that lie below the first free slot above the window each move up
  one chain position, the highest into the free slot, and the new prefix takes
  the old slot of its nearest ancestor. Downward, the max-descendant chain (the
  highest rule under the new prefix, then the highest rule under that one, and
  so on) down to the last free slot below the window moves down the same way,
  and the new prefix takes the old slot of the highest rule under it. The
  block takes the direction with fewer moves. An insert therefore moves at
  most as many rules as its chain holds, 128 for a route region of key width
  128.
- ACL region: at most one rule moves per priority band. Upward, the first rule
  of each band between the window and the nearest free slot above it moves to
  the slot of the next band's moving rule, and the last of them into the free
  slot. Downward, the last rule of each band moves the other way. Kept slots
  (see Scrub) are passed over. The block takes the direction with fewer moves, so an insert
  moves at most 255 rules.

- ACL_WIDE region: the unit of placement is an aligned pair of slots (2i,
  2i + 1), both free, and the ACL rule above holds for pairs in place of
  slots. At most one pair moves per priority band, so an insert moves at most
  255 pairs. REGION_FULL is given only when the region has no pair with both
  slots free.

The completion's ``moves`` field gives the number of rules moved, counting a
moved pair as one. Each move is counted in counter MOVES.

Execution and ordering
----------------------

The block executes one command at a time, in ring order. Each command takes
effect at one point in search order:

- INSERT: its rule is written (action, then data, then mask with valid, each
  step after the clean response of the one before) and it takes effect at the
  WRITE_MASK_VALID bus cycle. Searches put on the bus before that cycle see
  the table without the rule, and searches after it see the rule.
- DELETE: takes effect at the INVALIDATE bus cycle.
- MODIFY_ACTION: the new action is written no earlier than
  ``DEVICE_LATENCY_MAX + 6`` cycles after the command entered the execute
  stage. Searches taken before it entered return the old action. Searches
  taken after the write return the new one. Searches in between may return
  either, and once any search has returned the new action, every later one
  does.
- READ returns the rule from the block's shadow copy.
- A move changes no search result. It copies a rule from slot s to slot t:
  action at t, WRITE_DATA t, WRITE_MASK_VALID t, then INVALIDATE s, each step
  after the clean response of the one before. While both copies are valid they
  hold the same rule and action, so a search returns the same rule from
  either. An INSERT with moves takes effect at its own rule's
  WRITE_MASK_VALID, after the last move. A route INSERT's WRITE_MASK_VALID
  waits for its trie update, and if that update fails (TRIE_FULL, or
  ECC_ERROR from an unreadable node word) the mask is never written: the
  target is invalidated and quarantined, moves already done stay, and no
  search sees the rule.
- FLUSH_REGION takes effect when its flush override is set, before its first
  INVALIDATE: searches of the region taken from then on miss with the default
  action, which is the table after the flush.
- FENCE completes no earlier than ``DEVICE_LATENCY_MAX + 6`` cycles after it
  entered the execute stage.
- SWAP takes effect at its swap point, for every table at once (see SWAP).

A wide rule is written and removed as a pair, each step again after the clean
response of the one before:

.. list-table:: Write order of a wide rule
   :header-rows: 1

   * - Work
     - Order
     - The pair's answer changes at
   * - INSERT, or the target of a move
     - action at the head slot, WRITE_DATA tail, WRITE_MASK_VALID tail,
       WRITE_DATA head, WRITE_MASK_VALID head
     - the head's WRITE_MASK_VALID (starts to match)
   * - DELETE, or the source of a move
     - INVALIDATE head, INVALIDATE tail
     - the head's INVALIDATE (stops matching)

A wide INSERT therefore takes effect at its head's WRITE_MASK_VALID bus cycle
and a wide DELETE at its head's INVALIDATE bus cycle. A move of a pair writes
the whole target pair before it invalidates the source pair. MODIFY_ACTION
writes the action at the head slot with the hold given above, and READ returns
both halves from the shadow copy.

So every search returns the table before or after the command that was
running when it was taken, and never an older table than one some earlier
search has seen. Results are compared by hit and action.

A freed slot (after DELETE, a move, a flush or a repair) is quarantined. Its
action and device entry are not written again until every search taken before
its INVALIDATE has read its action. Each slot of a pair enters quarantine after
its own clean INVALIDATE, and a pair is written again only after both of its
slots have been released.

The ordering rules were model-checked (``make model``) with two small Murphi
models of three slots, an ancestor rule that moves up one slot and a longer
prefix inserted into the slot it left, followed by a MODIFY_ACTION of the new
rule. One model lets searches, device ops, responses and the quarantine
release interleave freely. The other runs the lookup pipeline cycle by cycle
at a latency of 2 with one reserved bus cycle in two. Both check that a
search returns the table before or after its command, never goes back, never
meets a valid slot with a partly written entry and never reads an action
rewritten under it, and that nothing deadlocks. In the cycle model the
MODIFY_ACTION write must come at least ``L + 2`` cycles after the command
entered execution, and a shorter hold broke the first check, so the hold of
``DEVICE_LATENCY_MAX + 6`` has margin. A quarantine release one cycle after
the registered INVALIDATE response was already safe, and the block uses four.
The message model also starts, in turn, with one device fault on the move: a
failed WRITE_DATA or WRITE_MASK_VALID, taken by the device or not, which is
rolled back by an INVALIDATE of the target and its quarantine, and a failed
INVALIDATE of the source, reissued up to four times and then left with both
copies in place. The first check holds in every case. The models leave out
the scrub, several searched keys, more than one move and latencies other than
2, and the cycle model also leaves out device errors.

The message model also runs the same command on wide rules. A moves from the
pair (0, 1) up to the free pair (2, 3) and P is then written into (0, 1), both
in the write order of a wide rule. Each wide search is a LOAD_KEY followed by
a SEARCH_WIDE, with any number of update ops between the two, and the
SEARCH_WIDE compares the whole key in one step. The model also checks that no
search matches a pair whose halves belong to two rules, and that a search
taken after the command has completed sees the table after it. A run starts
with no fault or with one fault, taken by the device or not, on any write of
either target pair or on either INVALIDATE of the source. A failed head
WRITE_MASK_VALID of P is read back, and any other failed write is rolled back.
With four searches the model explores 262,806 states in about 3 seconds and
finds no error and no deadlock.

Copies of the model with one rule changed were run to see what the rules
protect. None of these changes is kept in the model.

.. list-table:: Wide runs with a changed rule
   :header-rows: 1

   * - Change
     - Result
   * - Head written before tail, the read-back still of the head
     - Fails. P's head is valid and its tail WRITE_MASK_VALID is discarded
       with the parity flag. The read-back finds the head valid, so the
       command completes OK while P never matches, and a search whose
       SEARCH_WIDE comes after the completion returns A.
   * - Head written before tail, the read-back of the tail
     - Holds.
   * - Source tail invalidated before its head
     - Holds.
   * - Head compared at LOAD_KEY and tail at SEARCH_WIDE
     - Fails. A search's LOAD_KEY sees A's head in (0, 1) before the move,
       the target pair is written and the source invalidated before its
       SEARCH_WIDE, and the search misses, which is neither table.

So within a pair the tables are kept by the read-back following the write that
completes the pair, by writing the whole target pair before the source is
invalidated, and by rewriting a pair only once both slots are released. With
the tail written first, that completing write is the head's WRITE_MASK_VALID,
and the only part-written state that can be valid is a lone tail, which no
search matches because of bit 143. The wide part of the model leaves out the
scrub and its pair repairs, the fail-closed and flush overrides, FRAMING and
beats of the wrong kind, bus errors on LOAD_KEY and SEARCH_WIDE, faults on the
rollback INVALIDATEs, a second fault in one run and more than one pair move.
The cycle model has no wide searches.

A third message model (``make model``) puts a table swap between the two
beats of a wide search. Table 0 starts on region 0, whose pair (0, 1) holds
wide rule A. Wide rule B for the same key is inserted into the spare region
1 at pair (2, 3) in the write order of a wide rule, and a SWAP then exchanges
the regions of tables 0 and 1. After its completion the model either swaps
back at once or flushes region 0 (flush override, INVALIDATE of head and tail,
quarantine release, action cleared). Searches of table 0 are split into
LOAD_KEY and SEARCH_WIDE, any of these steps may fall between the two, the map
is read at the second beat, and the SWAP completes only once every search
taken before its swap point has read its action. The model checks that every
search answers with the rule of table 0 before or after the command running
at its second beat, and so never misses, that it answers from the region of
the map at its second beat, that no search sees the table before a command
after an older search saw the table after it, that no pair matches with
halves of two rules or two regions, and that nothing deadlocks. With four
searches it explores 7,309 states in under a second and finds no error and no
deadlock. It leaves out narrow searches, searches of the other table, the
SWAP checks and the batch-error flags, device faults, FRAMING and the timing
in cycles of the commit and the completion.

.. list-table:: Table swap runs with a changed rule
   :header-rows: 1

   * - Change
     - Result
   * - The device keeps the region of the LOAD_KEY word and compares the head
       in it (the device of release 1.1)
     - Fails. B is inserted, a search's LOAD_KEY carries
       region 0, the SWAP commits, and its SEARCH_WIDE carries region 1. The
       head is compared in region 0 and the tail in region 1, so neither A's
       pair nor B's pair matches, and the search misses while table 0 holds a
       rule both before and after the SWAP.
   * - The whole wide search takes the map at its first beat
     - Fails. A search's first beat is taken before the
       SWAP commits, and its second beat once the SWAP has completed and the
       flush of region 0 has entered the execute stage, before its override
       is set. It searches region 0 and returns A, while table 0 answers B
       both before and after the flush.

So a wide search must take its region for both halves at its second beat,
from the SEARCH_WIDE word, and the device must ignore the region of LOAD_KEY.

Where requests meet on one resource, the outcome is:

.. list-table:: Requests on one resource
   :header-rows: 1

   * - Case
     - Outcome
   * - Two commands on one handle
     - Executed in ring order. The second sees the first's result: INSERT h
       after DELETE h succeeds, and a second INSERT h is DUPLICATE_HANDLE.
   * - A search for a key whose rule is being inserted or deleted
     - Before or after the rule's WRITE_MASK_VALID or INVALIDATE bus cycle, as
       above.
   * - A search against MODIFY_ACTION of its rule
     - As above: old, then either, then new, never back.
   * - A lookup and an update command wanting one bus cycle
     - The lookup takes it. The update waits.
   * - A wide search and update ops between its two beats
     - The search sees the table as it is at its SEARCH_WIDE, as if it had
       been taken whole at its second beat.
   * - A wide search for a pair being written, moved or removed
     - Before or after the head's WRITE_MASK_VALID or INVALIDATE bus cycle.
       A pair with only its tail valid matches nothing.
   * - A region disable while a command for it is in the execute stage
     - Refused with SLVERR from the cycle after the command enters the stage.
       A disable that takes effect in the entry cycle itself makes the command
       complete TABLE_INVALID with nothing changed.
   * - A register write and a command of the same region
     - Only the actions can change while the region is enabled, and a search
       uses them as they are when its result is selected (see Results).
   * - Scrub against an insert, move, delete or repair of the same slot
     - The scrub drops a comparison whose reads overlap the update's work on
       the slot and reads the slot again later. It never repairs a slot on a
       comparison that overlapped an update.
   * - Scrub write-back of a corrected RAM word against a command's write
     - The command's write wins. The write-back is a locked read, correct and
       write, or is dropped when the word was written after the scrub read it.
   * - Scrub repair and a command
     - A repair runs between commands, never inside one. It starts only when
       no command is in the execute stage, and while a repair is requested or
       running the next command waits to enter the stage. A command already in
       the stage, including its planning, finishes first.
   * - A region enable or disable while a scrub repair is in progress
     - Refused with SLVERR (see Registers).
   * - A FLUSH_REGION and later commands or a region disable
     - Commands behind the flush execute after its completion. A disable of
       the region is refused while the flush is in the execute stage.
   * - A lookup and a SWAP
     - A lookup taken before the swap point uses the old map, and one taken
       in it or later the new map. A wide lookup counts from its second beat.
   * - A region disable while a SWAP is in the execute stage
     - Refused with SLVERR, for every region, from the cycle after the SWAP
       entered the stage until it leaves, unless the SWAP failed its syntax
       checks. A disable that takes effect in the entry cycle itself makes
       the SWAP complete BATCH_FAILED when it disables a new region of the
       commit set.
   * - A region degraded between a SWAP's entry and its swap point
     - The SWAP still commits, and the region goes live degraded (see SWAP).
   * - Two SWAPs built from one reading of ``TABLE_MAP``
     - Executed in ring order. The first commits, and the second completes
       STALE_TABLE_MAP with nothing changed.
   * - A set and a clear of one region's batch-error flag in one cycle
     - The flag is set.

Device errors during execution
------------------------------

A write that returns a parity error or no response may or may not have taken
effect, so the block commits nothing on such an outcome.

- WRITE_DATA of an INSERT fails: the target slot is invalidated, the command
  completes DEVICE_ERROR.
- WRITE_MASK_VALID of an INSERT fails: the block reads the slot's mask word
  back. Valid with the expected mask means the insert took effect, and it
  completes OK. Invalid means it did not, and it completes DEVICE_ERROR.
  Anything else, a read-back that fails included, is invalidated and it
  completes DEVICE_ERROR. A search that hits the slot after the failed write
  answers FAIL_CLOSED with the fail action until the read-back shows the
  insert took effect, or until the slot is written again, because
  the slot may hold the new rule before the rollback invalidates it.
- A failed INVALIDATE is reissued, up to four attempts. After the fourth
  failure the region is marked degraded and fail-closed, fault
  ``INVALIDATE_FAILED`` is queued and the command completes DEVICE_ERROR. Its
  searches then return the fail action until the region is recovered by
  FLUSH_REGION or a reset.
- WRITE_DATA or WRITE_MASK_VALID of a move fails: the source stays valid, the
  target is invalidated (with the retry rule) and quarantined, and the command
  stops and completes DEVICE_ERROR. Moves finished before it stay, because
  each left every search result unchanged. The completion's ``moves`` gives
  the moves finished.
- The target of a failed INSERT or move is not invalidated in four attempts:
  the region is degraded and fail-closed, and the target stays accounted as
  used, since the device may hold a partial or whole copy there. Its shadow
  entry stays clear, the source of a move keeps the rule, and FLUSH_REGION
  invalidates the target.
- The INVALIDATE of a move's source fails four times: the region is degraded
  and fail-closed, and the block keeps both copies accounted as used, since
  both may be valid in the device. That move is not counted in the
  completion's ``moves``. FLUSH_REGION invalidates both.

A wide rule follows the same rules, applied to its pair:

- Any of the four device writes of a target pair fails, in an INSERT or a
  move, other than the head's WRITE_MASK_VALID of an INSERT: the tail and
  then the head of the target pair are invalidated, each with the retry rule.
  The head's INVALIDATE is issued even when the tail's failed four times. The
  source pair of a move stays valid.
- Only the head's WRITE_MASK_VALID commits an INSERT, so the read-back after
  it fails reads the head's mask word. Valid with the expected mask completes
  OK. Anything else, an invalid head or a read-back that fails included, is
  rolled back as above, because the tail is valid, and completes
  DEVICE_ERROR. Searches that hit the head slot in the meantime fail closed,
  as for a narrow INSERT. A move's head WRITE_MASK_VALID is not read back, as
  for a narrow move.
- A target slot that is not invalidated in four attempts keeps its whole pair
  counted as used, with the region degraded and fail-closed.
- The source head's INVALIDATE of a move fails four times: the region is
  degraded and fail-closed, both pairs stay counted as used and the move is
  not counted. The source tail's INVALIDATE fails four times after a clean
  head INVALIDATE: the pair no longer matches, and the region is degraded and
  fail-closed with the tail slot counted as used. That move is done: the rule
  is at the target pair, and the move is counted in ``moves`` and in MOVES.
  The command completes DEVICE_ERROR without writing its own rule.
- A wide DELETE stops at an INVALIDATE that fails four times, and the block
  keeps its record of the rule. Both slots stay counted as used, and READ of
  its handle returns the rule until FLUSH_REGION, also when the head was
  invalidated cleanly and the rule no longer matches.

Every failed device op of an update command counts ``UPDATE_DEVICE_ERROR``
and queues fault ``UPDATE_DEVICE_ERROR``, once per attempt, so a DELETE whose
INVALIDATE fails twice before a clean one counts two. An error that the
command recovers from still counts.

FLUSH_REGION
------------

FLUSH_REGION removes every rule of a region and is the way to recover a
degraded or fail-closed region without a reset. It runs in the execute stage
like any command:

1. The region's flush override is set. Searches of the region taken from then
   on miss with the default action.
2. Every slot of ``[base, base + size)`` is invalidated, whatever the block's
   free map says, with the retry rule of device errors. First attempts go from
   the highest slot down, two at a time, and a retry may come after the next
   slot's first attempt. Each slot is quarantined after its clean INVALIDATE and is free
   after its release.
3. The region's shadow entries, the handle map entries that point into it, its
   trie nodes, its band table rows and the action words of its slot range are
   cleared. Words that cannot be read
   are not trusted: an unreadable handle map word is rebuilt from the shadow
   entries, a route region's trie nodes are found by sweeping the whole node
   RAM, every unreadable word met is rewritten with a valid codeword unless
   another region may own its node (see below), and the trie node free list
   is rebuilt.
4. If every slot was invalidated cleanly within its four attempts, DEGRADED
   and FAIL_CLOSED are cleared, the override is dropped, the region's
   batch-error flag is cleared and the command completes OK. Otherwise the
   region stays degraded and fail-closed, the override is dropped, and the
   command completes DEVICE_ERROR. Every slot whose INVALIDATE failed every
   retry, whether or not it held a rule, is counted as used in the region and
   given to no rule, because the device may still hold it valid, until an
   INVALIDATE of it is answered cleanly (a later FLUSH_REGION).

The sweep tells a trie node's owner from its region, prefix flag and child
flags, which sit together in one SECDED word of the node, so they can be read
even when another word of the node cannot. A flush never frees or rewrites a
node that another region may own:

- A node of another region is kept. If another of its words cannot be read,
  it is left as it is, and that region is degraded.
- A node whose owner word cannot be read is kept allocated and not
  rewritten. Every other enabled route region is degraded once, because any
  of them may own it. Each later flush of a route region takes that region
  off the node's list of possible owners, and the flush that takes off the
  last one frees the node. With no other route region enabled, it is freed at
  once. The block tracks up to eight such nodes at a time. A further one is
  kept allocated and degrades nothing, and it is handled as a new one by the
  first later flush that meets it with room in the table.

An ACL_WIDE region is flushed in the same way, heads and tails alike, and the
shadow entries of both halves are cleared.

The completion is written after the last response. FLUSH_REGION is allowed on
a degraded region. It takes about one reserved bus cycle per slot of the
region at full search load, plus the sweeps: about 4,100 cycles for the
shadow and handle map (4,100 more when a handle word has to be rebuilt) and,
for a route region, 8,200 for the trie node RAM.

SWAP
----

A SWAP replaces the table map. It is checked and executed like any other
command, in ring order. It enters the execute stage once the command before
it has finished, so every device write of the earlier commands has had its
response, and it waits for nothing else. Its syntax checks (reserved bits, and
a new map that is a permutation) run ahead of execution. Its state checks
(STALE_TABLE_MAP, then BATCH_FAILED) run when it enters the execute stage,
against the table map, the region registers and the batch-error flags that
the command before left. The reason table gives the order.

The expected map guards against a SWAP built from an old reading of
``TABLE_MAP``. Such a SWAP could otherwise write back the entry of a table
that another SWAP had just moved, and so undo a committed batch without any
error. The commit set names the tables whose new regions must be fit to go
live. Tables outside it are not checked, so you can move a degraded, disabled
or empty region out of the way to a table that nothing searches. A table in
the commit set is checked even when its region stays the same.

A rejected SWAP changes nothing and sets no batch-error flag, because it names
no region. A SWAP that passes its checks and whose new map equals the current
map completes OK and changes nothing, so it clears no flag either.

Any other SWAP that passes its checks commits. In one cycle every entry of the
map takes its new value, and the batch-error flag of every region that the
commit moves to another table is cleared. A region is moved when the table
that searches it after the commit differs from the one before. The first
cycle that uses the new map is the swap point.

.. list-table:: SWAP timing, counted from its entry into the execute stage
   :header-rows: 1

   * - Cycle
     - Event
   * - 0
     - SWAP enters the execute stage. State checks against the map, the
       region registers and the batch-error flags of this cycle.
   * - 1
     - The enables of the new regions of the commit set are checked again.
       From this cycle every region disable is refused.
   * - 8 at the latest
     - Swap point, if the SWAP commits
   * - swap point + ``DEVICE_LATENCY_MAX + 6`` at the earliest
     - Completion handed on to be written. The SWAP leaves the execute stage
       after its commit and its completion.

Every search taken before the swap point has returned its result when the
completion is written, so once you see the completion no result from the old
map is still in flight.

While a SWAP that passed its syntax checks is in the execute stage, from the
cycle after its entry until it leaves, a write that would disable any region
answers SLVERR and changes nothing, whether the SWAP then commits or not. No
region of the new map can therefore be disabled between the check and the
commit. A disable that takes effect in the entry cycle itself comes
before the refusal, and the SWAP then completes BATCH_FAILED if it disabled a
new region of the commit set.

The degraded state and the batch-error flags are taken at entry. A region that
is degraded after the SWAP entered the execute stage and before its swap point
still goes live. The degrade sets the region's batch-error flag, and the commit
clears it again when it moves the region, so after the completion only
``REGION_STATUS.DEGRADED`` and the fault record show it. The window is at most
eight cycles long. If this matters to you, read the new regions'
``REGION_STATUS`` after the SWAP's completion.

Batch-error flags
-----------------

Each region has a batch-error flag, shown in ``REGION_STATUS.BATCH_ERROR``.
It is set when work for the region may have been lost since the region was
last flushed or moved to another table, and a SWAP will not put a region with
the flag set into a table of its commit set.

.. list-table:: Batch-error flag events
   :header-rows: 1

   * - Event
     - Flags
   * - A ring entry whose opcode is not READ, FENCE or SWAP and whose table
       field is below 8 completes with any reason but OK (a rejection,
       DEVICE_ERROR or ECC_ERROR)
     - Set for the region that the table field names
   * - A region is degraded, by any cause
     - Set for that region
   * - A descriptor fetch fails (a completion with FETCH_ERROR)
     - Set for every region, because the lost entry's region cannot be known
   * - FLUSH_REGION of a region completes OK
     - Cleared for that region
   * - A SWAP commits and moves a region to another table
     - Cleared for that region
   * - Reset
     - Cleared for every region

A wide INSERT or READ and the EXTENSION taken with it count as one command,
whose own opcode and table field decide, so a wide INSERT that fails sets the
flag of its command's region once and a refused wide READ sets nothing. A lone
EXTENSION and an entry with an unknown opcode set the flag of the region that
their table field names, when it is below 8. A command that completes OK
sets nothing. The flag of a failed command is set before the next command's
state checks, so a SWAP right behind it sees the flag. A set and a clear of
the same region in the same cycle leave the flag set.

Atomic batches
--------------

You can change many rules of a table so that every search sees either all of
the change or none of it. You build the new version of the table in a spare
region while searches keep using the live one, then switch the table over with
one SWAP.

To replace table ``t``, which searches region ``o``:

#. Pick a spare region ``s`` that is reached from a table ``u`` that the
   packet processor does not search. Configure it with the type of ``o`` if
   it is not already, enable it and flush it. The flush empties it and
   clears its batch-error flag, which enabling alone does not.
#. Fill ``s`` with the whole new version of the table, using ordinary INSERT
   commands whose table field is ``s``. Handles are global, so the new rules
   need handles that the live version does not use.
#. Post a SWAP whose expected map is the map you read in ``TABLE_MAP``, whose
   new map differs only in that ``t`` names ``s`` and ``u`` names ``o``, and
   whose commit set holds ``t``. You can post it right behind the INSERTs in
   the same ring write, without waiting for their completions. If any of them
   was refused or failed, or ``s`` was degraded, the SWAP completes
   BATCH_FAILED and nothing changes.
#. Once the SWAP completes OK, every search of ``t`` taken from its swap point
   on uses the new rules, and no search with the old rules is still in flight.

After a failed batch, flush ``s`` and build the batch again. After a good one
you have two choices for ``o``, which table ``u`` now reaches:

- Undo the batch at once by a SWAP back, with the two entries exchanged again
  and ``t`` in the commit set. It passes, because ``o`` has had no command
  since the first SWAP moved it and cleared its flag.
- Recycle ``o`` by FLUSH_REGION once you no longer need the old version. It
  is then the spare region for the next batch. The flush can follow the SWAP
  at once, because no search of ``t`` uses ``o`` after the swap point.

One SWAP can commit several tables, a route table and its ACL table for
example, and they change at one point in search order. Atomicity is per
search, though, as said under Tables and regions. If two tasks of your
software can post SWAPs, each must build its SWAP from a fresh reading of
``TABLE_MAP``, and a SWAP that completes STALE_TABLE_MAP must be built again
from a new reading.

The live and the spare copy must fit in the device together, so a table that
holds more than half of the device's slots cannot be replaced in this way.
Change it by ordinary commands instead, each of which is atomic on its own.

Scrub
-----

While ``CTRL.SCRUB_ENABLE`` is set and start-up is done, the scrub reads every
device slot in turn, 0 to 4,095, with two READs (data word and mask word),
and compares data, mask and valid with the block's shadow copy. A free slot
is compared by its valid bit alone and must read invalid. A READ whose
response has the parity flag, or that gets no response, is a mismatch even
when the words agree. Each READ counts SCRUB_READS, and each finished pass
counts SCRUB_PASSES.

The scrub's reads use the bus cycles that updates leave, and its share of the
reserved cycles is given under TCAM bus. A pass takes at most 10 ms at 64 MHz
with searches on every cycle, also when update commands are offered back to
back.

A slot whose region has its flush override set is passed over without a
READ, because the flush is clearing it. A slot that an update is working on while the scrub
reads it is read again later. When the scrub is disabled, reads already issued
finish, and the scrub resumes at the next slot when it is enabled again.

A mismatch counts SCRUB_MISMATCHES and queues fault ``SCRUB_MISMATCH`` with
the slot and the cause bits in the detail field (bit 0 data, bit 1 mask, bit
2 valid, bit 3 parity flag or missing response). A slot of a degraded region
is reported and never rewritten. A mismatch found while its region is
degraded starts no repair. While its region stays degraded, a slot that
keeps mismatching is reported at its first mismatch only, and its later
mismatches count SCRUB_MISMATCHES without a record. When the region leaves
degraded, its slots are reported afresh.

A slot whose shadow entry cannot be read is not compared. It queues fault
``SCRUB_UNREADABLE`` with the slot, the region whose range holds it (if any)
and a detail of 0, and it does not count SCRUB_MISMATCHES. The shadow's read
also degrades the region (see ECC), so while the entry stays unreadable the
slot is reported once. It is then handed to a repair, which reads the entry
again and finishes SKIPPED while it still cannot be read.

Any other mismatch becomes a repair, which runs between commands:

1. The slot is read again and compared with the shadow as it is then. If they
   agree, nothing is done.
2. A slot that should be free is invalidated, with the retry rule.
3. A live rule is rewritten: the region is made fail-closed for searches,
   then INVALIDATE, quarantine release, action write, WRITE_DATA and
   WRITE_MASK_VALID, each after the clean response of the one before. The
   fail-closed override is cleared when the last response is clean. So a
   search of the region during a repair returns the fail action or the right
   rule, never a lower one.
4. A rewrite whose WRITE_DATA or WRITE_MASK_VALID fails is undone as a failed
   insert is (see Device errors during execution) and started again from its
   INVALIDATE, with the region still fail-closed, up to four attempts in all.

The override of a rewrite is sampled like the region's own fail-closed bit,
when a search is taken (see Results). Count cycles from the one in which the
response to the second READ of step 1 (the mask word) arrives. The override is
set in cycle 9, and later by each cycle that the repair's shadow entry read
waits behind the scrub's walk of the shadow entries and handle map or behind
an ECC backlog hold. A search of the region taken in that cycle or later is
fail-closed. The first INVALIDATE is on the bus 2 to 33 cycles after the
override is set, as the bus arbitration under TCAM bus allows, so every search
taken from the second cycle before that INVALIDATE on is fail-closed. The
override is cleared after the clean response that ends the rewrite, which is
the last WRITE_MASK_VALID's response, or the READ-back that shows the mask
when that WRITE_MASK_VALID failed. Searches taken up to the second cycle after
that response are fail-closed, and searches taken from the third cycle on see
the rewritten rule. None of these bounds depends on L. A failed rewrite keeps
the override until the region's own FAIL_CLOSED bit is set, so its searches
stay fail-closed without a gap. ``REGION_STATUS.FAIL_CLOSED`` does not show
the override. You can see it only in the search status and in counter
FAIL_CLOSED_RESULTS.

In an ACL_WIDE region each slot is compared with its own shadow entry, the
head with the head entry and the tail with the tail entry, against the words
of the Device words table. The two slots of a pair that an update is working
on are both passed over and read again later. A mismatch in either slot of a
live wide rule is repaired by rewriting the whole pair. Before step 3 the
repair reads the shadow entry of the pair's other slot, and the repair is
skipped when that entry cannot be read. The override is therefore set six
cycles later than for a narrow rule, in cycle 15 of the count above, and later
by each cycle that either shadow entry read waits. The other bounds of the
override are unchanged. In step 3 the region is made fail-closed, then the
head and the tail are invalidated in that order, both are released from
quarantine, and the pair is written in its write order (action at the head,
then tail data, tail mask, head data, head mask). The override is cleared
after the clean response of the head's WRITE_MASK_VALID, or after its
read-back. A failed pair rewrite is undone as a failed wide insert is and
started again from the head's INVALIDATE, up to four attempts in all. A slot
of a wide region that should be free only gets an INVALIDATE. Either way the
repair is one repair, reported and counted once, for the slot that mismatched.

Every finished repair queues fault ``SCRUB_REPAIR`` with the outcome in the
detail field (0 agreed, 1 invalidated, 2 rewritten, 3 failed, 4 skipped), and
an invalidated or rewritten slot counts SCRUB_REPAIRS. A repair is skipped,
with nothing written, when the slot's shadow entry cannot be read or its
region is degraded by the time the repair runs. A repair fails when an
INVALIDATE fails four times or the fourth rewrite attempt fails. The region is
then degraded and fail-closed, and an INVALIDATE that failed four times also
queues ``INVALIDATE_FAILED``. A slot that no enabled region holds has no region
to degrade, and its failed repair queues ``SCRUB_REPAIR`` alone.

A slot whose repair INVALIDATE failed four times, whether or not it held a
rule, is counted as used and given to no rule until an INVALIDATE of it is
answered cleanly (a later repair, or a FLUSH_REGION). In a region it counts in
that region's USED, so the region cannot be disabled until it is flushed. A
slot that no enabled region holds is kept as a stray slot, which counts in no
region. Enabling a region over a stray slot counts it in that region's USED
from then on, and a clean INVALIDATE of a stray slot by a later repair frees
it. A kept slot holds no rule, and it is never moved or copied. A slot kept
for a failed command, flush or repair of the enabled region that holds it
degrades and closes that region, so the region refuses every command that
could place or move a rule and fails every search closed until a FLUSH_REGION
frees the slot. A stray slot, and a slot kept by the start-up sweep, leave
their region open: a search that hits one fails closed (see Results), and in
an ACL region it is passed over as a slot that is neither free nor a member of
any band, also once a region is enabled over it. The block keeps up to
eight stray slots. A slot that would be a ninth is still kept as used, but
counted in no region, so from then on every region enable answers SLVERR
until reset (see Registers). Every failed
op counts and queues ``UPDATE_DEVICE_ERROR`` as the device error rules say,
except a parity flag on the re-read of step 1, which is the corruption under
repair. A missing response to that re-read does count.

The scrub also walks every word of the five protected RAMs (shadow entries,
action bank, handle map, trie nodes and band table). A corrected word is
written back by a locked read, correct and write, and the write-back is
dropped when the word was written after the scrub read it. An uncorrectable
word is handled as any read of it is (see ECC).

Registers
---------

Registers are 32 bits wide. Unmapped addresses read 0 and ignore writes with
OKAY. Writes to read-only registers are ignored with OKAY.

``TABLE_MAP`` reads the map held in the cycle after the read address is
accepted, which is the map that a lookup taken in that cycle uses. A read
whose address is accepted in the cycle before a swap point therefore shows
the new map, and a read that is answered after the SWAP's completion has been
written always shows it. ``REGION_STATUS`` bit 3 is read the same way.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x41544331
   * - 0x004
     - VERSION
     - RO
     - 0x00010001 (release 1.1), with the major number in [31:16] and the
       minor number in [15:0]
   * - 0x008
     - CTRL
     - RW
     - [0] START (set once, cannot be cleared), [1] CMD_ENABLE,
       [2] CPL_ENABLE, [3] QUIESCE, [4] SCRUB_ENABLE
   * - 0x00C
     - STATUS
     - RO
     - [0] INIT_DONE, [1] STARTED, [2] IDLE, [3] CPL_HALTED,
       [4] INIT_ERROR, [5] EXEC_BUSY
   * - 0x010
     - DEVICE_LATENCY
     - RW
     - [3:0] L, reset 12, 2 to 12. Writable only before START.
   * - 0x014
     - GLOBAL_FAIL_ACTION
     - RW
     - [31:0], reset 0
   * - 0x018
     - TABLE_MAP
     - RO
     - [3t+2:3t] region searched by table ``t``, for ``t`` from 0 to 7.
       [31:24] read 0. Reset 0x00FAC688, the identity.
   * - 0x020
     - CMD_BASE_LO
     - RW
     - [31:6] base address bits 31:6
   * - 0x024
     - CMD_BASE_HI
     - RW
     - [31:0] base address bits 63:32
   * - 0x028
     - CMD_LOG2_SIZE
     - RW
     - [3:0], 4 to 12, reset 4
   * - 0x02C
     - CMD_PROD
     - RW
     - [12:0]
   * - 0x030
     - CMD_CONS
     - RO
     - [12:0]
   * - 0x040
     - CPL_BASE_LO
     - RW
     - [31:6]
   * - 0x044
     - CPL_BASE_HI
     - RW
     - [31:0]
   * - 0x048
     - CPL_LOG2_SIZE
     - RW
     - [3:0], 4 to 12, reset 4
   * - 0x04C
     - CPL_PROD
     - RO
     - [12:0]
   * - 0x050
     - CPL_CONS
     - RW
     - [12:0]
   * - 0x060
     - ERR_STATUS
     - W1C
     - [0] CMD_PROD_ILLEGAL, [1] CPL_CONS_ILLEGAL, [2] CPL_WRITE_ERROR,
       [3] FETCH_ERROR
   * - 0x064
     - IRQ_STATUS
     - W1C
     - [0] COMPLETION, [1] FAULT
   * - 0x068
     - IRQ_ENABLE
     - RW
     - [0] COMPLETION, [1] FAULT, reset 0
   * - 0x070
     - FAULT_COUNT
     - RO
     - [5:0] records in the fault queue
   * - 0x074
     - FAULT_OVERFLOW
     - RO, write clears
     - Records dropped
   * - 0x078
     - FAULT_HEAD0
     - RO
     - [7:0] code, [10:8] region, [11] region valid, [27:16] slot
   * - 0x07C
     - FAULT_HEAD1
     - RO
     - [31:0] detail
   * - 0x080
     - FAULT_POP
     - WO
     - Any write removes the head record

A write of a value out of its range (DEVICE_LATENCY, the LOG2_SIZE registers),
a write of DEVICE_LATENCY after START, and a write of a ring's base or size
while that ring is enabled answer SLVERR and change nothing.

Each region ``r`` has six registers at ``0x100 + 0x20 * r``.

.. list-table:: Region registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00
     - REGION_CFG
     - RW
     - [0] ENABLE, [1] ACL (0 route, 1 ACL), [2] WIDE (with ACL, an
       ACL_WIDE region), [16:8] KEY_WIDTH
   * - +0x04
     - REGION_BASE
     - RW
     - [11:0] first slot
   * - +0x08
     - REGION_SIZE
     - RW
     - [12:0] slots
   * - +0x0C
     - REGION_DEFAULT_ACTION
     - RW
     - [31:0] action on a miss
   * - +0x10
     - REGION_FAIL_ACTION
     - RW
     - [31:0] deny or punt-to-CPU action
   * - +0x14
     - REGION_STATUS
     - RO
     - [0] DEGRADED, [1] FAIL_CLOSED, [2] FLUSH_ACTIVE, [3] BATCH_ERROR (see
       Batch-error flags), [28:16] USED (slots, two for a wide rule)

The two actions can be written at any time. Everything else can only be
written while the region is disabled. While it is enabled, a write of BASE
or SIZE, even of the value held, and a REGION_CFG write that would change ACL,
WIDE or KEY_WIDTH answer SLVERR. Enabling a region answers SLVERR and changes
nothing when:

- its size is 0 or ``base + size`` is over ``SLOT_COUNT``,
- KEY_WIDTH is 0, or over 280 in an ACL_WIDE region, over 140 in a narrow ACL
  region or over 128 in a route region,
- WIDE is set without ACL,
- it is ACL_WIDE and its base or its size is odd,
- its slot range overlaps another enabled region,
- a slot was kept as used outside every enabled region while eight stray
  slots were kept, or the start-up sweep could not tell which slots are still
  valid (see Scrub and Reset and start-up), until reset.

Disabling a region answers SLVERR while its USED count is not 0 (rules, or
slots kept as used after a failed INVALIDATE, stray slots included once the
region is enabled over them), while the execute stage holds
a command for it (from the cycle after the command enters it), or while a SWAP is in the execute stage (see SWAP).

A REGION_CFG write that sets or clears ENABLE answers SLVERR and changes
nothing while a scrub repair is in progress, from its re-read of the slot to
its ``SCRUB_REPAIR`` record, so that the region that holds the slot under
repair cannot change during the repair. For the same reason it answers
SLVERR from START until ``STATUS.INIT_DONE``, while the start-up sweep's kept
slots are counted.

A degraded region refuses every command but READ and FLUSH_REGION. A
fail-closed region answers every search with its fail action. DEGRADED and
FAIL_CLOSED clear only on recovery by FLUSH_REGION or reset.

Counters
~~~~~~~~

``COUNTER[i]`` at ``0x200 + 4 * i`` is a 32-bit wrapping event counter. Any
write clears it. Counters are exact. An event counted in the cycle of the
clearing write, or in the cycle before it, is kept in the counter after the
clear.

.. list-table:: Counters
   :header-rows: 1

   * - i
     - Name
     - Counts
   * - 0
     - SEARCHES
     - Lookup results, one for each narrow request, good wide pair or FRAMING
       result
   * - 1
     - KEY_PARITY
     - Results with status KEY_PARITY
   * - 2
     - SEARCH_DEVICE_ERROR
     - Results with status DEVICE_ERROR
   * - 3
     - NO_TABLE
     - Results with status NO_TABLE
   * - 4
     - ACTION_ECC
     - Results with status ECC
   * - 5
     - FAIL_CLOSED_RESULTS
     - Results with status FAIL_CLOSED
   * - 6
     - MISSING_RSP
     - Missing device responses
   * - 7
     - EXTRA_RSP
     - Extra device responses
   * - 8
     - WRONG_TAG
     - Responses with a wrong tag
   * - 9
     - ECC_CORRECTED
     - Corrected single-bit errors in any protected RAM
   * - 10
     - ECC_UNCORRECTABLE
     - Uncorrectable words read in any protected RAM
   * - 11
     - COMMANDS_OK
     - Completions with reason OK
   * - 12
     - COMMANDS_REJECTED
     - Completions with a rejection reason
   * - 13
     - COMMANDS_FAILED
     - Completions with DEVICE_ERROR or ECC_ERROR
   * - 14
     - MOVES
     - Rule moves
   * - 15
     - UPDATE_DEVICE_ERROR
     - Failed device ops of update commands, one per attempt
   * - 16
     - SCRUB_READS
     - Scrub device READs
   * - 17
     - SCRUB_REPAIRS
     - Scrub repairs that invalidated or rewrote a slot
   * - 18
     - INDEX_ILLEGAL
     - Refused ring index writes
   * - 19
     - FETCH_ERRORS
     - Descriptor fetches with an error
   * - 20
     - SCRUB_MISMATCHES
     - Scrub comparisons that found a mismatch
   * - 21
     - SCRUB_PASSES
     - Finished scrub passes over every slot
   * - 22
     - FRAMING
     - Results with status FRAMING
   * - 23
     - WIDE_SEARCHES
     - SEARCH_WIDE ops issued

COMMANDS_OK, COMMANDS_REJECTED and COMMANDS_FAILED count completions, so a
wide INSERT or READ counts two, one for the command and one for its EXTENSION.
Each completion counts once, also one that is written again after a refused
write.

Fault queue
~~~~~~~~~~~

The fault queue holds 32 records. Every record queued sets
``IRQ_STATUS.FAULT``. When the queue is full, or a unit produces records
faster than the queue takes them (one per cycle over all units), new records
are dropped and ``FAULT_OVERFLOW`` counts them. A record dropped in the cycle
of a write that clears FAULT_OVERFLOW, or in the cycle before it, is counted
after the clear. Read the head with
FAULT_HEAD0 and FAULT_HEAD1, then write FAULT_POP. While the queue is empty
both head registers read 0 and FAULT_POP does nothing.

.. list-table:: Fault codes
   :header-rows: 1

   * - Code
     - Name
     - Raised when
   * - 0x01
     - KEY_PARITY
     - A lookup result had status KEY_PARITY
   * - 0x02
     - SEARCH_DEVICE_ERROR
     - A lookup result had status DEVICE_ERROR
   * - 0x03
     - MISSING_RSP
     - A device response was missing
   * - 0x04
     - EXTRA_RSP
     - A device response came when none was due
   * - 0x05
     - WRONG_TAG
     - A device response had the wrong tag
   * - 0x06
     - ECC_ACTION
     - An action word read by a search or by the ECC walk was uncorrectable
   * - 0x07
     - ECC_SHADOW
     - A shadow entry word was uncorrectable
   * - 0x08
     - ECC_HANDLE
     - A handle map word was uncorrectable
   * - 0x09
     - ECC_TRIE
     - A trie node word was uncorrectable
   * - 0x0A
     - ECC_BAND
     - A band table word was uncorrectable
   * - 0x0B
     - INVALIDATE_FAILED
     - An INVALIDATE failed four times and the region was degraded
   * - 0x0C
     - UPDATE_DEVICE_ERROR
     - A device op of an update command failed
   * - 0x0D
     - CMD_PROD_ILLEGAL
     - A CMD_PROD write was refused
   * - 0x0E
     - CPL_CONS_ILLEGAL
     - A CPL_CONS write was refused
   * - 0x0F
     - FETCH_ERROR
     - A descriptor fetch failed
   * - 0x10
     - CPL_WRITE_ERROR
     - A completion write failed
   * - 0x11
     - SCRUB_REPAIR
     - A scrub repair finished (detail: outcome)
   * - 0x12
     - SCRUB_MISMATCH
     - The scrub found a mismatch (detail: cause bits)
   * - 0x13
     - INIT_SWEEP_ERROR
     - The start-up INVALIDATE sweep failed four passes
   * - 0x14
     - SCRUB_UNREADABLE
     - The scrub could not compare a slot, because its shadow entry is
       uncorrectable
   * - 0x15
     - FRAMING
     - A lookup result had status FRAMING

Records whose fields are not given elsewhere in this document carry the
following. Where no region is named, FAULT_HEAD0 bit 11 is clear and the
region field carries no meaning. A slot that is not named is 0.

.. list-table:: Fault record fields
   :header-rows: 1

   * - Code
     - Region
     - Slot
     - Detail
   * - KEY_PARITY
     - region searched
     -
     - [15:0] lookup tag
   * - SEARCH_DEVICE_ERROR
     - region searched
     -
     - [15:0] lookup tag, [16] missing response or wrong tag, [17] parity flag
   * - FRAMING
     - named region (see Pairing), valid when it is enabled
     -
     - [15:0] lookup tag of the result
   * - MISSING_RSP, WRONG_TAG
     - region field of a SEARCH, LOAD_KEY or SEARCH_WIDE
     - slot of the op (0 for those three)
     - [4:0] tag received (WRONG_TAG), [12:8] tag expected, [18:16] op code
   * - EXTRA_RSP
     -
     - ``tcam_rsp_index`` of the response
     - [4:0] tag received. Bits 12:8 carry no meaning.
   * - ECC_ACTION
     - region searched, or the region that holds the slot
     - slot of the action word
     - [15:0] lookup tag (0 when found by the ECC walk)
   * - ECC_SHADOW
     - the enabled region that holds the slot, or else the region of a valid
       entry whose word 0 can be read
     - slot of the entry
     - [5:0] the entry's uncorrectable 64-bit words, bit w for entry bits
       64w+63 to 64w. From bit 0 up, the entry holds valid (1 bit), region
       (3), handle (12), priority (8), trie node (13), action (32), key (140),
       mask (140) and the tail bit (1), which is set in the entry of a wide
       rule's tail.
   * - ECC_HANDLE
     -
     - handle
     - [0] met by FLUSH_REGION
   * - ECC_TRIE
     - owner of the node where it can be told
     -
     - [12:0] node number
   * - ECC_BAND
     - region of the band
     - slot added to or removed from the band, 0 for steps 0, 3 and 8
     - [7:0] priority, [11:8] step. Step 0 is the scrub's walk, with the
       priority of the word's own band. Step 3 reads the nearest used bands
       around an ACL INSERT's priority, and step 8 the next used band while
       moves are planned, both with the priority searched from. Step 4 adds a
       slot to the rule's band (INSERT, move target) and step 5 removes it
       (DELETE, move source), with the rule's priority.
   * - INVALIDATE_FAILED
     - region degraded
     - slot left valid (for a flush, the last one)
     - 4, the attempts made
   * - UPDATE_DEVICE_ERROR
     - region of the command, or the enabled region that holds the repair's slot, if any
     - slot of the op
     - [2:0] op code, [8] missing response
   * - SCRUB_REPAIR
     - the enabled region that holds the slot, if any
     - slot of the repair
     - [2:0] outcome (see Scrub)
   * - SCRUB_MISMATCH
     - the enabled region that holds the slot, if any
     - slot compared
     - [3:0] cause bits (see Scrub)
   * - INIT_SWEEP_ERROR
     -
     -
     - INVALIDATEs of the last pass that failed

ECC
~~~

Single-bit errors in the shadow entries, action bank, handle map, trie nodes
and band table are corrected on read and counted. An uncorrectable word is
counted, queues a fault and marks its region degraded, or every region when
the word does not tell its region (a handle map word, for example).

While a shadow entry stays uncorrectable, ``ECC_SHADOW`` is queued for it at
its first uncorrectable read only, and later reads of it count
ECC_UNCORRECTABLE without a record. The block remembers up to eight such
entries. An entry is reported afresh once it has been written or read clean,
and every entry is reported afresh after any region leaves degraded, as the
scrub reports a recovered region's slots afresh. While eight entries are
remembered, any other unreadable entry is reported at each read. These are
the reads of a shadow entry:

- DELETE, MODIFY_ACTION and READ read the entry at the handle's slot once. A
  wide READ then reads the tail entry once, unless the head entry could not
  be read. A rejected command reads no entry.
- An INSERT reads the source entry of each of its moves once, in move order
  and one move ahead of the device ops, and for a pair the head entry and
  then the tail entry, even when the head entry could not be read. It reads
  no further source once a move has failed or a source entry could not be
  read, and it reads no other entry.
- FLUSH_REGION reads no entry of its own region. When it rebuilds the handle
  map, it reads every entry outside the region once.
- FENCE reads no entry.
- The scrub reads the entry of a slot once for each comparison, and a
  comparison passed over for a busy slot is made again. A repair reads the
  entry once more, and the repair of a live wide rule also reads the other
  entry of its pair once. The ECC walk reads every entry once a pass.

A shadow entry word tells its region by its slot, through the base and size
of the enabled region that holds the slot. For a slot that no enabled region
holds, the region named in the entry is used if that part of the entry can be
read, and every region is degraded otherwise. An unreadable handle map word
met by FLUSH_REGION degrades nothing, because the flush rebuilds it.

An uncorrectable word met while a command commits, after its device writes
took effect (a band table word of an ACL INSERT or DELETE, for example),
degrades the region, and the command completes with the outcome of its device
writes.

Trie node words are the exception to the last rule. A node reached from a
region's root that cannot be read degrades that region. A node word whose
region cannot be told (a node met by the ECC walk, a free-list word, or a free
node or a node of the flushed region met by a flush sweep) queues fault
``ECC_TRIE`` without a region and degrades nothing, because no rule depends on
a free or flushed node. A flush sweep that
meets another region's node or a node whose owner cannot be read follows the
rules of FLUSH_REGION. A route INSERT that meets such a word while it
takes nodes off the free list completes ECC_ERROR and changes nothing. The
word is rewritten with a valid codeword and the rest of the free list is set
aside, so later route inserts use only the nodes that deletes free, and
complete TRIE_FULL while fewer than two are free. A FLUSH_REGION of any route
region, even an empty one, rebuilds the free list from the whole node RAM.

The ECC counters are exact at any error rate. Each counter takes one event per
cycle, and any excess waits in a backlog. While the backlog holds 128 or more
events, the shadow takes no new command or scrub access until it drains, and
the trie, which keeps a backlog of its own, takes no new request or ECC walk
read.
Searches never wait, because the action reads of lookups add at most one event
per cycle.

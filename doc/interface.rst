.. ============================================================================
.. interface.rst: Dingwall-ACL datasheet
.. ============================================================================

=========================
Dingwall-ACL datasheet
=========================

1. Description
==============

Dingwall-ACL is a multi-field packet classifier for one 200 GbE switch pipe.
It holds up to 4,096 ternary rules on a 192-bit key, or 2,048 rules on a
384-bit key, in 16 rows of 256 rule slots. Rows are grouped in 8 pairs, and
each pair is bound at run time to one profile. A pair bound to a profile with
an IPv6 key is wide: its two rows hold 256 rules of 384 bits. Any other bound
pair is narrow and holds 512 rules of 192 bits.

Each lookup is one beat of parsed header fields. The profile named with the
beat selects the key layout and the pairs to search. The rule that matches
with the highest priority gives the action. When no rule matches, the
profile's miss action is returned. When a table read by the lookup holds an
uncorrectable error, or a row of the profile is being rebuilt, the profile's
fail-safe action is returned with the error flag set.

Rules are written through a command stream. The block places each rule by
priority, writes it with tokens that travel down the lookup pipeline in slot
order, and answers every command on a completion stream. A lookup never stalls
for an update and always sees the rule table as it stood before or after each
update.

Every table is protected by a SECDED code. Single-bit errors are corrected
without any effect on results. Double-bit errors are flagged on the first
lookup that reads them, and array words are rebuilt from an ECC-protected rule
shadow.

The block runs on one clock at 425 MHz and accepts one lookup per cycle, 425
million lookups per second against the 297.6 Mpps needed at 64-byte frames.

2. Ports
========

The ports of ``dw_acl_top`` are listed below. All ports are synchronous to
``clk``. Stream interfaces follow AXI4-Stream and the register interface
follows AXI4-Lite.

================  =====  =====  ==============================================
Port              Dir    Bits   Description
================  =====  =====  ==============================================
clk               in     1      Clock, 425 MHz
rst_n             in     1      Asynchronous reset, active low
s_lk_tvalid       in     1      Lookup beat valid
s_lk_tready       out    1      Lookup beat accepted
s_lk_tdata        in     512    Header fields (section 4)
s_lk_tuser        in     18     [3:0] profile, [17:4] packet length in bytes
m_rs_tvalid       out    1      Result valid
m_rs_tready       in     1      Result accepted
m_rs_tdata        out    128    Result (section 7)
s_cmd_tvalid      in     1      Command beat valid
s_cmd_tready      out    1      Command beat accepted
s_cmd_tdata       in     256    Command beat (section 9)
s_cmd_tlast       in     1      Last beat of a command
m_cpl_tvalid      out    1      Completion beat valid
m_cpl_tready      in     1      Completion beat accepted
m_cpl_tdata       out    256    Completion beat (section 9)
m_cpl_tlast       out    1      Last beat of a completion
s_axil_awvalid    in     1      Write address valid
s_axil_awready    out    1      Write address accepted
s_axil_awaddr     in     16     Write byte address
s_axil_awprot     in     3      Ignored
s_axil_wvalid     in     1      Write data valid
s_axil_wready     out    1      Write data accepted
s_axil_wdata      in     32     Write data
s_axil_wstrb      in     4      Byte strobes
s_axil_bvalid     out    1      Write response valid
s_axil_bready     in     1      Write response accepted
s_axil_bresp      out    2      OKAY (0) or SLVERR (2)
s_axil_arvalid    in     1      Read address valid
s_axil_arready    out    1      Read address accepted
s_axil_araddr     in     16     Read byte address
s_axil_arprot     in     3      Ignored
s_axil_rvalid     out    1      Read data valid
s_axil_rready     in     1      Read data accepted
s_axil_rdata      out    32     Read data
s_axil_rresp      out    2      OKAY (0) or SLVERR (2)
irq               out    1      Interrupt, active high, level
================  =====  =====  ==============================================

The lookup and result streams carry one beat per transfer and have no
``tlast``. Address bits [1:0] of AXI4-Lite accesses are ignored.

3. Clock, reset and initialization
==================================

3.1 Reset
---------

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer, so the logic leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. Reset clears all control state. Rules, counters, the
error log and all configuration registers are lost, and every register takes
its reset value (section 13). The block has one clock domain, so a reset always
resets the whole block.

While ``rst_n`` is low, ``s_lk_tready``, ``s_cmd_tready``, ``m_rs_tvalid``,
``m_cpl_tvalid``, every AXI4-Lite ready and valid output and ``irq`` are low.
Transfers in progress when reset is asserted are lost, including lookups
whose results were not yet delivered and commands whose completions were not
yet delivered.

3.2 Initialization
------------------

After reset the block writes every table to zero contents with valid check
bits. During initialization ``s_lk_tready`` and ``s_cmd_tready`` are low, and
``STATUS.INIT_DONE`` is 0. Initialization ends at most 16,384 cycles after the
logic leaves reset (the measured figure is given in the README, from
``make test``). ``STATUS.INIT_DONE`` then reads 1 and both input streams may
accept transfers.

The AXI4-Lite slave answers from the first cycle after reset, during
initialization included. Registers written during initialization keep their
values.

4. Lookup interface
===================

4.1 Lookup beat
---------------

A lookup is one beat on ``s_lk_tdata``. Its fields are given below, bit 0
being the least significant bit. Multi-byte fields are plain binary numbers,
so an IPv4 address 10.0.0.1 is 0x0A000001. Reserved bits are ignored.

==========  ====  ==================================================
Bits        Name  Field
==========  ====  ==================================================
47:0        DMAC  Destination MAC address
95:48       SMAC  Source MAC address
111:96      ETYP  EtherType
127:112     VLAN  VLAN tag control: [11:0] VID, [12] DEI, [15:13] PCP
255:128     DIP   Destination IP address (IPv4 in bits 159:128)
383:256     SIP   Source IP address (IPv4 in bits 287:256)
391:384     PROT  IPv4 protocol or IPv6 next header
397:392     DSCP  Differentiated services code point
399:398     ECN   Ignored
415:400     SPRT  L4 source port
431:416     DPRT  L4 destination port
439:432     TCPF  TCP flags (CWR to FIN)
447:440     INP   Ingress port
455:448     HV    Header-valid flags
511:456     --    Reserved
==========  ====  ==================================================

The header-valid flags are listed below.

===  ======  ==========================================
Bit  Name    Meaning
===  ======  ==========================================
0    VLAN    A VLAN tag is present
1    IPV4    An IPv4 header is present
2    IPV6    An IPv6 header is present
3    L4      The L4 port fields are valid
4    TCP     The TCP flags field is valid
===  ======  ==========================================

``s_lk_tuser`` carries the profile ID in bits [3:0] and the packet length in
bytes in bits [17:4]. The length is returned with the result and is counted
by the byte counters.

4.2 Keys
--------

The key builder forms one key per lookup from the beat and the profile. The
key type is the profile's ``KTYPE`` field. IPv4 and L2 keys are 192 bits
(narrow). IPv6 keys are 384 bits (wide). The tables below give the field
positions. Fields are copied from the beat as given, with no check of the
header-valid flags, except for the following rules:

* An optional field is zero unless the profile enables it.
* VID and PCP are zero unless the VLAN flag is set.
* The TCP flags are zero unless the TCP flag is set.

Every bit not listed is zero, so a rule can match it as a wildcard.

The IPv4 5-tuple key is narrow.

==========  ==========================  ========
Bits        Field                       Optional
==========  ==========================  ========
31:0        Source IPv4 address         no
63:32       Destination IPv4 address    no
71:64       Protocol                    no
87:72       L4 source port              no
103:88      L4 destination port         no
109:104     DSCP                        DSCP
117:110     TCP flags                   TCPF
129:118     VLAN VID                    VLAN
132:130     VLAN PCP                    VLAN
140:133     Ingress port                INPORT
191:160     Range hits                  no
==========  ==========================  ========

The L2 key is narrow.

==========  ==========================  ========
Bits        Field                       Optional
==========  ==========================  ========
47:0        Destination MAC             no
95:48       Source MAC                  no
111:96      EtherType                   no
123:112     VLAN VID                    VLAN
126:124     VLAN PCP                    VLAN
134:127     Ingress port                INPORT
140:135     DSCP                        DSCP
148:141     TCP flags                   TCPF
191:160     Range hits                  no
==========  ==========================  ========

The IPv6 5-tuple key is wide.

==========  ==========================  ========
Bits        Field                       Optional
==========  ==========================  ========
127:0       Source IPv6 address         no
255:128     Destination IPv6 address    no
263:256     Next header                 no
279:264     L4 source port              no
295:280     L4 destination port         no
301:296     DSCP                        DSCP
309:302     TCP flags                   TCPF
321:310     VLAN VID                    VLAN
324:322     VLAN PCP                    VLAN
332:325     Ingress port                INPORT
383:352     Range hits                  no
==========  ==========================  ========

Range hit bit *i* of the 32-bit range field is the output of range checker
*i* (section 6).

4.3 Rows and strides
--------------------

Each row matches a 192-bit row key in 48 stages of 4 bits. Every row of a
narrow pair takes key bits 191:0. The even row of a wide pair takes key bits
191:0 and the odd row takes bits 383:192. Stage *j* of a row matches row key
bits [4j+3:4j].

A rule is given as a value and a mask of the same width as its key. A key
matches the rule when every key bit whose mask bit is 1 equals the value bit.
Key bits whose mask bit is 0 are wildcards, and their value bits are ignored.

5. Profiles and pair binding
============================

The block has 16 profiles, each set by registers (section 13.5). A profile
holds a key type, four optional-field enables, a 64-bit miss action and a
64-bit fail-safe action. The key type cannot change while a pair is bound to
the profile, and such a write is refused with SLVERR.

A pair is either unbound or bound to exactly one profile, and is set by the
pair bind command (section 9). The pair is wide when its profile's key type is
IPv6 and narrow otherwise. A bind is accepted only while the pair holds no
valid rule. A lookup searches the rows of every pair bound to its profile
when it enters the array (section 11.1) and ignores all other rows. A profile
with no bound pair returns its miss action.

The positions of a profile are ordered by pair number, then row, then slot.
A narrow pair contributes its even row's slots 0 to 255, then its odd row's
slots 0 to 255. A wide pair contributes slots 0 to 255 once. A position is
reported as ``row * 256 + slot``, using the even row for a wide rule.

6. Range checkers
=================

The block has 32 range checkers. Checkers 0 to 15 compare the L4 source port
and checkers 16 to 31 compare the L4 destination port. Each checker has one
32-bit register holding its low bound in bits [15:0] and its high bound in
bits [31:16], so both bounds change in one write. A checker hits when the L4
flag of the beat is set and low <= port <= high. The reset value 0x0000FFFF
has its low bound above its high bound and never hits.

The hit bits are appended to every key (section 4.2), so a rule can require a
port range by setting the matching mask bit and value bit, instead of being
expanded into prefixes.

7. Results
==========

7.1 Result beat
---------------

Each lookup gives exactly one result beat on ``m_rs_tdata``, in the order the
lookups were accepted. The fields are given below.

==========  =====  ====================================================
Bits        Name   Field
==========  =====  ====================================================
63:0        ACT    Action (section 8)
75:64       RID    Rule ID of the matching rule, zero unless HIT
79:76       PROF   Profile of the lookup
80          HIT    A rule matched
81          MISS   No rule matched, ACT is the miss action
82          FAIL   ACT is the fail-safe action
83          ERR    Error flag
97:84       LEN    Packet length from ``s_lk_tuser``
127:98      --     Zero
==========  =====  ====================================================

Exactly one of HIT, MISS and FAIL is set. ERR is set exactly when FAIL is set.

7.2 Result selection
--------------------

The result is chosen in this order:

1. FAIL with the profile's fail-safe action when any row of the profile read
   an array word or valid word with an uncorrectable error for this lookup,
   when any row of the profile is marked for repair, when the winning rule's
   action word has an uncorrectable error, or when a configuration register
   used by the profile holds an uncorrectable error (section 11.5).
2. HIT with the action and rule ID of the matching rule that comes first in
   rule order (section 10).
3. MISS with the profile's miss action.

A single-bit error in any table never changes a result.

7.3 Latency and rate
--------------------

The block accepts one lookup per cycle. A result is valid a fixed number of
cycles after its lookup was accepted, when the result stream was ready and
no earlier result is waiting. The figure is given in the README and is
measured by ``make test`` (test ``latency``). The limit is 128 cycles.

The result buffer holds 128 results. The block holds ``s_lk_tready`` low while
the buffer space, less the lookups in flight, is used up, so backpressure on
the result stream never loses a lookup. The block also holds ``s_lk_tready``
low for at most one cycle in eight to make room for table maintenance that
needs an empty slot (section 11.3).

8. Actions
==========

An action is 64 bits. The block interprets only the counter enable bit. The
other fields are returned as written.

==========  ========  ==============================================
Bits        Name      Meaning
==========  ========  ==============================================
0           PERMIT    1 permit, 0 deny
1           REDIR     Redirect to the queue in QUEUE
2           MIRROR    Mirror to the session in SESSION
3           TRAP      Send to the control processor
4           COUNT     Count hits of this rule (section 12)
7:5         --        Returned as written
15:8        QUEUE     Redirect queue
23:16       SESSION   Mirror session
31:24       --        Returned as written
63:32       USER      Returned as written
==========  ========  ==============================================

9. Commands and completions
===========================

9.1 Command packets
-------------------

The control processor sends one command per packet on the 256-bit command
stream. The last beat of a packet has ``s_cmd_tlast`` set. The first beat is
the header. Insert and full modify commands add the rule's value and mask in
the beats listed below; every other command is one beat.

=============  ========================================================
Key width      Beats after the header
=============  ========================================================
Narrow         value[191:0], mask[191:0]
Wide           value[191:0], value[383:192], mask[191:0], mask[383:192]
=============  ========================================================

The header fields are given below. Fields not used by an opcode are ignored.

==========  ========  =================================================
Bits        Name      Field
==========  ========  =================================================
7:0         OP        Opcode
31:16       TAG       Returned in the completion
43:32       RID       Rule ID, 0 to 4,095
47:44       PROF      Profile (insert, modify, bind)
48          WIDE      Key width of the rule: 1 for a 384-bit key
49          ACTONLY   Modify the action only
50          UNBIND    Bind: leave the pair unbound
59:56       PAIR      Pair (bind), 0 to 7
79:64       PRIO      Priority, higher wins
191:128     ACTION    Action (insert, modify)
==========  ========  =================================================

The opcodes are listed below.

======  =========  ====================================================
Code    Name       Effect
======  =========  ====================================================
0x01    INSERT     Add rule RID to profile PROF
0x02    DELETE     Remove rule RID
0x03    MODIFY     Change the action, or the priority, key and action
0x04    READ       Return rule RID
0x05    BIND       Bind PAIR to PROF, or unbind it
0x06    FENCE      Complete after every earlier command has taken effect
======  =========  ====================================================

9.2 Completions
---------------

Every command gives exactly one completion packet, in command order. A
completion is one beat, except a successful READ, which adds the rule's value
and mask beats in the command layout. The completion header is given below.

==========  ========  ==================================================
Bits        Name      Field
==========  ========  ==================================================
7:0         OP        Opcode of the command
15:8        STATUS    Status
31:16       TAG       Tag of the command
43:32       RID       Rule ID of the command
55:48       MOVES     Rules moved to place this rule
79:64       POS       Position of the rule (INSERT, MODIFY, READ)
95:80       PRIO      Priority (READ)
99:96       PROF      Profile (READ)
100         WIDE      Key width (READ)
191:128     ACTION    Action (READ)
==========  ========  ==================================================

Fields not listed for the opcode, and all fields of a refused command except
OP, STATUS, TAG and RID, are zero. A READ returns the value bits with the
wildcard bits zero.

POS holds the position of the new copy for INSERT and full MODIFY, and the
rule's current position for action-only MODIFY and READ. BIND and FENCE name
no rule, and their RID field returns bits [43:32] of the command header
unchanged. MOVES saturates at 255.

The status codes are listed below.

======  ===============  ==================================================
Code    Name             Meaning
======  ===============  ==================================================
0x00    OK               Done
0x01    RID_IN_USE       INSERT of a rule ID that is in use
0x02    RID_UNKNOWN      DELETE, MODIFY or READ of a rule ID not in use
0x03    WRONG_WIDTH      WIDE differs from the profile's key width
0x04    TABLE_FULL       The profile has no free position
0x05    PAIR_NOT_EMPTY   BIND of a pair that holds a valid rule
0x06    MALFORMED        The packet is not a valid command
0x07    LOST_RECORD      The rule's shadow record was lost to an error
0x08    MOVE_NEEDED      Placement needs rule moves (section 10.3)
======  ===============  ==================================================

9.3 Checks
----------

A refused command changes nothing. The checks are made in this order, and the
first that fails gives the status:

1. MALFORMED: an unknown opcode, a beat count other than the opcode's, a RID
   of 4,096 or more in an INSERT, DELETE, MODIFY or READ (of the rule count in
   a reduced build), or a PAIR of 8 or more in a BIND (of the pair count in a
   reduced build).
2. LOST_RECORD for INSERT, DELETE, MODIFY and READ when the rule ID map entry
   of RID holds a double-bit error.
3. RID_IN_USE for INSERT. RID_UNKNOWN for DELETE, MODIFY and READ.
4. MALFORMED for a MODIFY whose PROF is not the profile of the pair that holds
   the rule.
5. LOST_RECORD for READ and action-only MODIFY when the rule's shadow record
   holds a double-bit error (in either row of a wide rule) or is not in the
   valid state.
6. WRONG_WIDTH for INSERT and full MODIFY: WIDE must be 1 exactly when the
   profile's key type is IPv6.
7. TABLE_FULL for INSERT and full MODIFY: no position of the profile is free.
8. MOVE_NEEDED for INSERT and full MODIFY that need moves in a build without
   them (``FEATURES.MOVES`` is 0).
9. LOST_RECORD for INSERT and full MODIFY when the shadow record at the free
   position chosen by placement holds a double-bit error or still reads as
   valid, or when moves are blocked by a lost record (section 10.3).
10. PAIR_NOT_EMPTY for BIND.

10. Rule order and placement
============================

10.1 Rule order
---------------

Within a profile, a rule with a higher priority comes first. Among rules of
equal priority, the rule inserted earlier comes first. A full MODIFY counts
as a new insert of the rule, and an action-only MODIFY keeps the rule's place.
The first matching rule in this order is the lookup's hit.

The block keeps the rules of a profile sorted in this order over the
profile's positions (section 5), so the first matching position wins.

10.2 Placement
--------------

An insert of priority *p* is placed in the gap after the last valid rule of
priority *p* or higher and before the first valid rule of priority lower than
*p*. Let *A* be the index, in the profile's position order, of the last rule
with priority *p* or higher (-1 when there is none) and *B* the index of the
first rule with a lower priority (*N*, the number of positions of the
profile, when there is none). When *B - A > 1*, every position between them
is free and the rule is placed at index floor((*A* + *B*) / 2).

A full MODIFY is placed as an insert of its new priority with the old copy
ignored, so *A* and *B* are found as if the old copy were absent and the old
copy's position can lie in the gap. That position is never taken. When the
middle index is the old copy's position, the next index in the gap is taken,
or the previous one when the next is not in the gap. When the gap holds no
free position other than the old copy's, the command needs moves (section
10.3). The old
copy's position also counts as occupied for TABLE_FULL. The old copy stays
valid until the new copy is complete.

10.3 Moves
----------

When the gap holds no free position but the profile has one elsewhere, rules
are moved by one position each to open the gap. Let *D* be the last free index
below *A* and *U* the first free index above *A* (every free index lies above
when *A* is -1). Moving toward *D* takes *A* - *D* moves and places the rule at
index *A*. Moving toward *U* takes *U* - *A* - 1 moves and places the rule at
index *A* + 1. The side with fewer moves is used, and the side of *D* when both
need the same number. The old copy of a fully modified rule is moved like any
other rule when it lies on the chain.

Each move copies a rule into the free position next to it and then switches
the valid bits of both copies in one step, so the rule never disappears from
the table and the rules keep their relative order. The moves start at the
free position and end next to the gap, and the rule is written last. A moved
rule keeps its rule ID, action and counters.

A rule whose shadow record was lost (section 11.3) is never moved. When the
chain of the chosen side holds such a rule, or the shadow record of its free
position is damaged or still reads as valid, the other side is used. When neither side can be used,
the command answers LOST_RECORD and changes nothing.

Each move takes 21 cycles (one action write, 16 column writes, one valid swap
and a 3-cycle record read). An insert that needs *m* moves completes about
52 + 21 *m* cycles after its first command beat, so the update limit of
section 16 holds for chains of up to 38 moves. This build does not yet keep a
free position in every 16-slot block, so a chain can reach the far end of the
profile and exceed that limit.

11. Updates, errors and repair
==============================

11.1 Update visibility
----------------------

Every change to a table read by lookups enters the lookup pipeline as a token
in one slot, and takes effect at every table when that slot passes it. A
lookup sees the tokens of every earlier slot and not the token in its own
slot, so it sees each update either entirely or not at all. An insert writes
the rule's action, then its key bits, then sets its valid bit. A delete
clears the valid bit. A full MODIFY writes a new copy and then sets the new
valid bit and clears the old one in one token. When a set and a clear of one
valid bit meet in one slot, the set wins.

A BIND is also a token, applied at the entry of the array pipeline. Every
lookup samples its row mask (the rows of the pairs bound to its profile) and
the narrow or wide mode of every pair there, and carries them to the row
merge. A lookup in a slot after the bind's slot uses the new binding, and a
lookup in that slot or an earlier one uses the old binding.

The following windows apply, counted in clock cycles at the lookup port.

* A command's completion is valid only after all of its tokens have entered
  the pipeline. A lookup accepted in a cycle after the completion's first
  valid cycle sees the table after the command.
* A lookup accepted 16 or more cycles before the handshake of the command's
  first beat sees the table before the command.
* A lookup accepted between these two points sees the table either before or
  after the command.

Commands take effect in command order, so a lookup sees the table after some
prefix of the commands. A FENCE completes after every earlier command has
taken effect.

A register write to a profile or a range checker takes effect in the cycle
after both its address and data have been accepted, and its write response
follows. A lookup accepted after the cycle in which ``s_axil_bvalid`` is first
asserted for the write sees the new value. A lookup accepted 128 or more
cycles before the write's data handshake sees the old value. A lookup between
these points sees either value. Register writes take effect in the order
they are made.

11.2 Error protection
---------------------

Every table is protected by an extended Hamming code that corrects one error
and detects two. The code words are listed below.

===================  =====================  ==========  =====================
Table                Data bits              Check bits  Word
===================  =====================  ==========  =====================
Array                256, one per slot      10          Row, stage, word
Valid matrix         64                     8           Row, 64 slots
Action table         76, action and RID     8           Position
Rule shadow, key     64, 8 strides          8           Row, slot, 8 stages
Rule shadow, meta    99, rule fields        8           Row, slot
Rule ID map          13, position, in use   6           Rule ID
Priority index       16                     6           Position
Row bounds           32, high and low       7           Row
Free bitmaps         64                     8           Row, 64 slots
Counters             64                     8           Rule ID, packets or
                                                        bytes
Configuration        32, 8 or 64            7, 5 or 8   Register
Action staging       32                     7           Register
Pair bindings        6, profile and mode    5           Pair
===================  =====================  ==========  =====================

The code is fixed as follows. Data bit *k* sits at the *k*-th code word
position *p*, counting from *p* = 3 upward and skipping powers of two. Check
bit *i*, for *i* below the Hamming width *r*, is the parity of the data bits
whose position has bit *i* set. Check bit *r* is the parity of every data and
check bit. The syndrome is the overall parity of the received word above the
*r* recomputed Hamming bits, so one flipped data bit at position *p* gives the
syndrome {1, *p*}, and a flipped overall parity bit gives {1, 0}. Data that is
all zero has check bits that are all zero.

Every read of a word corrects a single-bit error, and the corrected value is
written back in place. A double-bit error in an array word, a valid word or
an action word read by a lookup makes that lookup return the fail-safe
action with the error flag.

The pair bindings in the table above are the copy read by lookups at the
entry of the array pipeline. The following state carries no check bits in the
current build: the pair bindings held by the update engine, which
``BIND[p]`` reads and placement uses, and the result buffer. An upset in one
of them is neither corrected nor flagged. Double-bit errors in the priority
index, the row bounds and the free bitmaps are detected but not yet acted on.
Only the configuration registers, the action staging register and the pair
bindings report their errors to the error counters and the log, all under
the configuration table (section 13.6).

11.3 Scrub and repair
---------------------

The scrubber reads every word of every table once per scrub interval
(``SCRUB_IVL`` cycles, 1 ms at 425 MHz by default). An array scrub read covers
one word address in every row and stage, and also checks one valid word of
every row (valid word *w* mod 4 for array word *w*). The scrubber drops the
write-back of a single-bit error when the word has been written since the
error was found, because the corrected value it carries may be out of date. A
write of the whole word has already repaired the error, and an error left in
place by a write of other bits is found again by a later read.

Array and action table scrub reads, injections into those tables, and column
writes over a lost shadow record need a slot with no lookup. When such a token
has waited 8 slots, the block holds ``s_lk_tready`` low for one cycle to make
one, and it does so for at most one cycle in any eight. The count of slots
waited advances on every slot, whether or not a lookup is offered, so a
forced bubble can fall in a cycle in which no lookup was offered.
``STAT_BUBBLES`` counts every forced bubble.

A double-bit error in an array word sets the repair flag of its row, so every
lookup of a profile that includes the row returns the fail-safe action. The
word is rebuilt from the rule shadow and the flag is cleared within 2 us (850
cycles) of the first read that found the error. An update of a rule in a row
under rebuild waits for the rebuild, so it can take longer than its usual
bound by at most the rebuild time.

A rebuild of a row waits until the update engine has finished the slot it is
writing in that row, with its action, every column, its valid token and its
shadow record, and only then reads the shadow. The repair flag of a row holds
one reason for each open rebuild of the row. A rebuild sets its reason with a
flag token when it opens and clears it when it completes, and the row stays
marked while any reason is set, so the mark is removed only when no open
rebuild remains.

A double-bit error in a shadow record loses that rule's source. The error is
logged with its row and slot and sets ``IRQ_RAW.SHADOW_LOST``. Only DELETE and
full MODIFY of the rule are accepted from then on (section 9.3). A rebuild
that needs the lost record keeps the row's repair flag set until the rule is
deleted or rewritten.

The current build has no scrubber or repair engine (``FEATURES.SCRUB`` is 0).
Array errors are corrected inline and flagged, but not written back or
rebuilt, so every later lookup that reads a word with a double-bit error
still returns the fail-safe action. No token needs an empty slot, so
``s_lk_tready`` is never held low for maintenance.

11.4 Error injection
--------------------

The injection registers flip one or two chosen bits of one code word, data or
check bits, without updating its check bits. An injection into a table read by
lookups enters the pipeline as a token and takes effect in slot order against
the writes around it. A write to the same word in an earlier slot is applied
first and the injection flips bits of the written word. A write in a later
slot replaces the bits it writes. An injection into a word that is being
written in the same slot is applied after the write.

An injection into the array needs a slot with no lookup, and the slot after it
must be empty as well, because the stage writes the flipped bits in the next
slot's cycle. An injection into the action table needs a slot with no lookup.

11.5 Configuration protection
-----------------------------

The profile registers, the range checkers, the action staging register and
the pair bindings read by lookups are held with check bits and corrected on
use. A single-bit error is corrected and written back without any effect on
results. A double-bit error in a register of profile *p* marks *p* as
damaged. One in a range checker or in the binding of any pair marks every
profile as damaged, because any profile may use range bits and the rows of a
damaged pair are unknown. Every lookup of a damaged profile returns the
fail-safe action with the error flag until the damaged word is rewritten.
Reads return the corrected value.

A register is rewritten by a write with every byte strobe set (byte 0 is
enough for a profile control register), because a write with a strobe low
keeps the damaged bytes. A binding is rewritten by a BIND command for its
pair, and because a bind is accepted only while the pair holds no valid rule,
the rules of a pair with a damaged binding must be deleted first. The damage
mark stays set for 128 cycles after the rewrite, and for a register the write
response is held until it clears, so a lookup that read the damaged value is
never answered without the flag. While the control register of a bound
profile is damaged, a rewrite is refused only when it sets KTYPE to 3, so the
register can always be repaired. A double-bit error in the action staging
register affects no lookup (section 13.5).

12. Counters
============

Each rule ID has a 64-bit packet counter and a 64-bit byte counter. A hit
whose action has COUNT set adds one packet and the lookup's length. Hits on
consecutive cycles are all counted. An INSERT clears the counters of its rule
ID in the same slot that makes the rule valid, so no hit of an earlier rule
with the same ID is counted against it and no hit of the new rule is lost. A
MODIFY keeps the counters.

A snapshot reads both counters of one rule ID at one instant, optionally
clearing them, and holds the values in the snapshot registers. Hits in the
cycles around the snapshot are counted exactly once, before or after it.

The current build has no counters (``FEATURES.COUNTERS`` is 0).

13. Registers
=============

13.1 Access
-----------

Registers are 32 bits wide at byte offsets below 0x10000. Byte strobes apply
to each byte. Unmapped offsets read zero and ignore writes. Writes to
read-only registers are ignored. Every access answers OKAY except the profile
control and action writes listed in section 13.5, which answer SLVERR. The registers of
a feature that ``FEATURES`` shows absent read zero and ignore writes.

Access types: RO read only, RW read and write, W1C write one to clear, WO
write only (reads zero).

13.2 Map
--------

The register map is given below.

===============  ===================  ======  =============================
Offset           Name                 Access  Description
===============  ===================  ======  =============================
0x0000           ID                   RO      0x44574143
0x0004           VERSION              RO      0x00010000
0x0008           CONFIG               RO      Build geometry
0x000C           FEATURES             RO      Features present
0x0010           CTRL                 RW      Control
0x0014           STATUS               RO      Status
0x0020           IRQ_RAW              W1C     Interrupt events
0x0024           IRQ_ENABLE           RW      Interrupt enables
0x0028           IRQ_PENDING          RO      IRQ_RAW and IRQ_ENABLE
0x0100 + 4i      RANGE[i]             RW      Range checker i, 0 to 31
0x0200 + 4p      BIND[p]              RO      Binding of pair p, 0 to 7
0x0400 + 0x20n   PROF[n].CTRL         RW      Profile n control
+ 0x08           PROF[n].MISS_LO      RW      Miss action [31:0]
+ 0x0C           PROF[n].MISS_HI      RW      Miss action [63:32]
+ 0x10           PROF[n].FAIL_LO      RW      Fail-safe action [31:0]
+ 0x14           PROF[n].FAIL_HI      RW      Fail-safe action [63:32]
0x0800 + 8t      ERR[t].SEC           RW      Single-bit errors of table t
0x0804 + 8t      ERR[t].DED           RW      Double-bit errors of table t
0x0880           LOG_STATUS           RO      Error log status
0x0884           LOG_HEAD0            RO      Oldest log entry, kind
0x0888           LOG_HEAD1            RO      Oldest log entry, address
0x088C           LOG_POP              WO      Remove the oldest entry
0x0900           INJ_CTRL             RW      Injection control
0x0904           INJ_ADDR             RW      Injection address
0x0908           INJ_BITS             RW      Injection bit positions
0x0920           SCRUB_IVL            RW      Scrub interval in cycles
0x0924           SCRUB_PASSES         RO      Completed scrub passes
0x0940           STAT_CMDS            RO      Completions sent
0x0944           STAT_REFUSED         RO      Completions with status not OK
0x0948           STAT_MOVES           RO      Rules moved
0x094C           STAT_UPD_MAX         RO      Longest update in cycles
0x0950           STAT_REBUILDS        RO      Rebuilds done
0x0954           STAT_RBD_MAX         RO      Longest rebuild in cycles
0x0958           STAT_BUBBLES         RO      Lookup slots held for maintenance
0x095C           STAT_LOOKUPS         RO      Lookups accepted
0x0A00           SNAP_CTRL            RW      Counter snapshot control
0x0A04           SNAP_STATUS          RO      Snapshot status
0x0A08           SNAP_PKT_LO          RO      Packets [31:0]
0x0A0C           SNAP_PKT_HI          RO      Packets [63:32]
0x0A10           SNAP_BYTE_LO         RO      Bytes [31:0]
0x0A14           SNAP_BYTE_HI         RO      Bytes [63:32]
===============  ===================  ======  =============================

13.3 Identity and control
-------------------------

``CONFIG`` gives the build geometry: [7:0] rows, [15:8] log2 of slots per row,
[19:16] stride bits, [31:24] row key bits.

``FEATURES`` has one bit per optional part: [0] MOVES, [1] SCRUB (scrubber and
repair engine), [2] COUNTERS, [3] INJECT (injection into the array, valid
matrix and action table), [4] ERRLOG (error counters and log). Injection into
the configuration registers is always present. The current build reads
0x00000011.

The control and status fields are listed below.

=========  =====  ============  ======  ===================================
Register   Bits   Name          Reset   Meaning
=========  =====  ============  ======  ===================================
CTRL       0      SCRUB_EN      1       Run the scrubber
CTRL       1      STATS_CLEAR   0       Write 1 to clear the STAT registers
STATUS     0      INIT_DONE     0       Initialization has ended
STATUS     1      ENGINE_BUSY   0       A command is being processed
STATUS     2      REPAIR        0       A rebuild is open
STATUS     3      LOG_NONEMPTY  0       The error log holds an entry
=========  =====  ============  ======  ===================================

``STATS_CLEAR`` reads 0.

13.4 Interrupts
---------------

An event sets its bit in ``IRQ_RAW``, and writing 1 clears it. ``irq`` is high
from the cycle after any bit of ``IRQ_PENDING`` is set until the cycle after
none is. All three registers reset to 0. The
events are listed below.

===  ===============  ===============================================
Bit  Name             Event
===  ===============  ===============================================
0    SEC              A single-bit error was counted
1    DED              A double-bit error was counted
2    SHADOW_LOST      A shadow record was lost
3    LOG_OVERFLOW     An error log entry was dropped
4    CMD_REFUSED      A completion with a status other than OK was sent
5    COUNTER_ERROR    A counter word had a double-bit error
===  ===============  ===============================================

13.5 Profiles, range checkers and bindings
------------------------------------------

The fields of ``PROF[n].CTRL`` are listed below. The register resets to 0.

=====  =======  ===============================================
Bits   Name     Meaning
=====  =======  ===============================================
1:0    KTYPE    Key type: 0 IPv4, 1 IPv6, 2 L2
4      VLAN     Add VLAN VID and PCP to the key
5      DSCP     Add DSCP to the key
6      TCPF     Add the TCP flags to the key
7      INPORT   Add the ingress port to the key
=====  =======  ===============================================

A write that sets KTYPE to 3, or that changes KTYPE of a profile bound to a
pair, answers SLVERR and changes nothing.

The miss and fail-safe actions reset to 0 (deny). A write to one of the four
``_LO`` registers of any profile is held in one shared staging register, and a
write to a ``_HI`` register writes its own half and the staged low half
together, so an action changes in one step. A ``_LO`` register reads the
low half in use. While the staging register holds a double-bit error, a write
to any ``_HI`` register answers SLVERR and changes nothing, until a ``_LO``
register is written with every byte strobe set.

``RANGE[i]`` holds the low bound in [15:0] and the high bound in [31:16], and
resets to 0x0000FFFF.

The fields of ``BIND[p]`` are listed below. The register resets to 0, and
its other bits read 0. A read accepted after a BIND completion becomes valid
returns the new binding.

=====  =======  ===============================================
Bits   Name     Meaning
=====  =======  ===============================================
3:0    PROF     Profile of the pair, 0 while the pair is unbound
8      BOUND    The pair is bound
9      WIDE     The pair is wide, 0 while the pair is unbound
=====  =======  ===============================================

13.6 Error counters and log
---------------------------

The tables are numbered as listed below. ``ERR[t].SEC`` and ``ERR[t].DED``
count single-bit and double-bit errors of table *t*. They saturate at
0xFFFFFFFF, and any write clears the register written.

===  ===============  ==========================================
t    Table            Log address
===  ===============  ==========================================
0    Array            [21:18] row, [9:4] stage, [3:0] word
1    Valid matrix     [21:18] row, [1:0] word
2    Action table     [11:0] position
3    Rule shadow      [23] bank, [15:0] word address
4    Rule ID map      [11:0] rule ID
5    Priority index   [11:0] position
6    Counters         [11:0] rule ID
7    Configuration    [15:0] byte offset of the register
===  ===============  ==========================================

In the configuration table, the action staging register is reported at byte
offset 0x0600 and the binding of pair *p* at the offset of ``BIND[p]``.

The error log holds 16 entries, oldest first. ``LOG_STATUS`` holds the number
of entries in [7:0] and the number of dropped entries in [31:16], saturating.
``LOG_HEAD0`` holds the table in [2:0], the kind in [3] (0 single, 1 double)
and the syndrome in [15:4]. ``LOG_HEAD1`` holds the address in [23:0]. Both
read 0 while the log is empty. A write to ``LOG_POP`` removes the oldest
entry. The syndrome holds the Hamming syndrome in its low bits and the overall
parity syndrome above it. When several tables report a new error in one
cycle, the lowest-numbered table is logged and the others are counted as
dropped. A new error is logged once, however often it is read. When the log is
full, new entries are dropped and counted and ``IRQ_RAW.LOG_OVERFLOW`` is set.

13.7 Error injection
--------------------

``INJ_CTRL`` holds the table in [2:0], TWO in [4] and GO in [31].
``INJ_ADDR`` holds the address in the log format. For the configuration
table this is the byte offset of the register as the log reports it (the
``_LO`` offset for a miss or fail-safe action, 0x0600 for the staging
register), and any other address does nothing, the ``BIND`` offsets
included. ``INJ_BITS`` holds the first bit position in [15:0] and the second
in [31:16]. Bit positions count the data bits first, then the Hamming check
bits in order, then the overall parity bit. Writing GO as 1 flips the first bit, and
also the second when TWO is set. GO reads 1 until the injection is done, which
for the configuration table is the cycle after the write. An
injection into a table whose feature is absent is ignored and GO reads 0 at
once.

13.8 Statistics
---------------

The STAT registers are 32-bit counters that wrap, cleared by
``CTRL.STATS_CLEAR``. ``STAT_UPD_MAX`` holds the largest number of cycles from
a command's first beat to its completion, saturating at 0xFFFF.

13.9 Counter snapshot
---------------------

``SNAP_CTRL`` holds the rule ID in [11:0], CLEAR in [16] and GO in [31].
Writing GO as 1 reads both counters of the rule ID, clears them when CLEAR is
set, and loads the four SNAP count registers. ``SNAP_STATUS`` holds DONE in
[0] and the rule ID's sticky counter error in [1].

14. Concurrent requests
=======================

Where two requests can meet on one rule, register or table word, the outcome
is given below.

=============================================  ==============================
Requests                                       Outcome
=============================================  ==============================
Two commands on one rule ID                    Done in command order
Lookup during an update                        Table before or after (11.1)
Register write to a range checker or profile   Old or new value (11.1)
under traffic
Two register writes                            Done in the order accepted
Snapshot during hits of the same rule          Each hit counted once, before
                                               or after the snapshot
Injection into a word being written            Slot order (11.4)
Set and clear of one valid bit in one slot     The set wins (11.1)
Write to a word whose error awaits write-back  Write-back dropped (11.3)
Bind on a pair with an insert before it        The insert takes effect first,
                                               so the bind is refused
Bind, then a lookup of the old profile         Lookups in slots after the
                                               bind's slot ignore the pair
Delete of a rule, then bind of its pair        No lookup of the new profile
                                               ever sees the deleted rule
Command during a rebuild of its row            Waits for the rebuild (11.3)
Error found twice before its write-back        Logged and counted once
=============================================  ==============================

15. Build configurations
========================

The RTL is built in three configurations from one source, selected by a
define. The figures in this datasheet are those of the full-size build.

===============  =========  =====  ======  ========  ========  ========
Build            Define     Rows   Slots   Stride    Row key   Rule IDs
===============  =========  =====  ======  ========  ========  ========
Full size        (none)     16     256     4 bits    192       4,096
Small            SMALL      4      32      4 bits    192       4,096
Proof            PROOF      2      8       2 bits    12        16
===============  =========  =====  ======  ========  ========  ========

The defines are ``DW_ACL_CFG_SMALL`` and ``DW_ACL_CFG_PROOF``. In the proof
build each row key is the low 12 bits of its half of the key, and only those
bits of a rule are stored and matched.

16. Limits
==========

The limits the block is built to are listed below.

===========================================  =====================
Quantity                                     Limit
===========================================  =====================
Lookup rate                                  297.6 Mpps sustained,
                                             zero lost
Lookup latency                               128 cycles, fixed
Update, moves included, at 1 M updates/s     850 cycles
and 90% fill
Rebuild of a double-bit error                850 cycles
Scrub of every word                          1 ms
Initialization                               16,384 cycles
===========================================  =====================

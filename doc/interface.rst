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

The AXI4-Lite slave accepts requests from the second cycle after the logic
leaves reset, during initialization included. Registers written during
initialization keep their values.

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
valid rule, which the block reads from the free bitmap words of the pair's two
rows (section 9.3). A lookup searches the rows of every pair bound to its
profile when it enters the array (section 11.1) and ignores all other rows. A
profile with no bound pair returns its miss action.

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
123:112     PRED      Rule ID of the rule just ahead of the new rule
                      (INSERT, full MODIFY)
127         PREDV     PRED is valid (INSERT, full MODIFY)
191:128     ACTION    Action (READ)
==========  ========  ==================================================

Fields not listed for the opcode, and all fields of a refused command except
OP, STATUS, TAG and RID, are zero. A READ returns the value bits with the
wildcard bits zero.

POS holds the position of the new copy for INSERT and full MODIFY, and the
rule's current position for action-only MODIFY and READ. A later move can
change a rule's position, so POS is only a snapshot. BIND and FENCE name no
rule, and their RID field returns bits [43:32] of the command header
unchanged. MOVES saturates at 255.

PRED and PREDV are set only for an INSERT or full MODIFY that answers OK.
PREDV is 1 when a rule of the profile comes before the new rule in the order
of section 10.1, and PRED is then the ID of the nearest such rule. PREDV is 0
when the new rule is the first of its profile, and PRED is then zero. The old
copy of a fully modified rule is never named, because it is gone once the
command completes. Moves never change the relative order of two rules, so PRED
stays correct until one of the two rules is deleted or fully modified.

The status codes are listed below.

======  ===============  ==================================================
Code    Name             Meaning
======  ===============  ==================================================
0x00    OK               Done
0x01    RID_IN_USE       INSERT of a rule ID that is in use
0x02    RID_UNKNOWN      DELETE, MODIFY or READ of a rule ID not in use
0x03    WRONG_WIDTH      WIDE differs from the profile's key width
0x04    TABLE_FULL       The profile has no free position
0x05    PAIR_NOT_EMPTY   BIND of a pair that holds or may hold a valid rule
0x06    MALFORMED        The packet is not a valid command
0x07    LOST_RECORD      The rule's shadow record was lost to an error
======  ===============  ==================================================

9.3 Checks
----------

A refused command changes nothing, apart from the moves of a chain stopped by
a lost record (section 10.3), which leave every rule and answer as it was. The
checks are made in this order, and the first that fails gives the status:

1. MALFORMED: an unknown opcode, a beat count other than the opcode's, a RID
   of 4,096 or more in an INSERT, DELETE, MODIFY or READ (of the rule count in
   a reduced build), or a PAIR of 8 or more in a BIND (of the pair count in a
   reduced build).
2. LOST_RECORD for INSERT, DELETE, MODIFY and READ when the rule ID map entry
   of RID holds a double-bit error that its rebuild could not clear (section
   11.6).
3. RID_IN_USE for INSERT. RID_UNKNOWN for DELETE, MODIFY and READ.
4. MALFORMED for a MODIFY whose PROF is not the profile of the pair that holds
   the rule.
5. LOST_RECORD for READ and action-only MODIFY when the rule's shadow record
   holds a double-bit error (in either row of a wide rule) or is not in the
   valid state.
6. WRONG_WIDTH for INSERT and full MODIFY: WIDE must be 1 exactly when the
   profile's key type is IPv6.
7. LOST_RECORD for INSERT and full MODIFY when placement would read a word
   whose double-bit error waits on a lost record (section 11.6): a free
   bitmap word of the profile's pairs, the row bound of a profile row that
   holds a valid rule, or the priority index entry of a valid rule in a row
   that placement compares. The compared rows are the row of the last rule of
   higher priority, the row of the first rule of lower priority and the row
   of the old copy of a full MODIFY, whose own entry and row bound are not
   read. A double-bit error that a rebuild will clear is waited for first.
8. TABLE_FULL for INSERT and full MODIFY: no position of the profile is free,
   or placement needs moves and the nearest free position on each side lies
   in a row pair that holds no valid rule (section 10.3).
9. LOST_RECORD for INSERT and full MODIFY when the shadow record at the free
   position chosen by placement holds a double-bit error or still reads as
   valid, when moves are blocked by a lost record (section 10.3), or when the
   shadow record of the rule that PRED would name holds a double-bit error.
10. PAIR_NOT_EMPTY for BIND when a free bitmap word of the pair shows a
    valid rule. A word with a double-bit error whose rebuild waits on a lost
    record is taken as showing one until the word has been rebuilt, from the
    records or from the rule ID map (section 11.6). A BIND that finds a double-bit error
    that a rebuild will clear waits until the rebuild has ended and is then
    checked on the rebuilt word.

A lost shadow record of the rule itself does not refuse DELETE, nor a full
MODIFY unless check 7 applies. Both remove the rule and then rewrite its
record (section 11.6).

The row bound and index entry cases of check 7, the second case of check 8
and every case of check 9 depend on positions that the block chose, so a
profile that has a free position can answer OK or TABLE_FULL while one of its
bound pairs holds no valid rule, and OK or LOST_RECORD while a shadow record
of the profile is lost.

10. Rule order and placement
============================

10.1 Rule order
---------------

Within a profile, a rule with a higher priority comes first. The order among
rules of equal priority is free: the block chooses a rule's place among them
when the rule is placed, and keeps it from then on. A full MODIFY places the
rule again as a new insert, and an action-only MODIFY keeps the rule's place.
The first matching rule in this order is the lookup's hit.

The block keeps the rules of a profile sorted in this order over the
profile's positions (section 5), so the first matching position wins. The
completion of an INSERT or full MODIFY names the rule just ahead of the new
one (PRED, section 9.2), so software can keep a copy of the order by placing
the new rule directly after PRED, or first when PREDV is 0. Moves never change
the relative order of two rules.

10.2 Placement
--------------

An insert of priority *p* may take any free position in its gap, which runs
from after the last valid rule of priority higher than *p* to before the first
valid rule of priority lower than *p*. Rules of priority *p* can lie inside
the gap. The block takes the free position of the gap nearest the middle of
the gap. The position chosen is not part of the interface beyond PRED and POS.

A full MODIFY is placed as an insert of its new priority with the old copy
ignored, so the old copy can lie in the gap. Its position is never taken, and
it counts as occupied for TABLE_FULL. The old copy stays valid until the new
copy is complete.

10.3 Moves
----------

When the gap holds no free position but the profile has one elsewhere, rules
are moved by one position each to open the gap. The block finds the nearest
free position before the gap and the nearest after it, and takes the side
that needs fewer moves, the side before the gap when both need the same
number. The new rule is placed at the end of the gap next to that side. The
old copy of a fully modified rule is moved like any other rule when it lies
on the chain.

Each move copies a rule into the free position next to it and then switches
the valid bits of both copies in one step, so the rule never disappears from
the table and the rules keep their relative order. The moves start at the
free position and end next to the gap, and the new rule is written last. A
moved rule keeps its rule ID, action and counters.

A chain never moves a rule into a row pair that holds no valid rule, so
software can empty a pair of a live profile and bind it again. A side whose
nearest free position lies in such a pair is not used. Placement can take a
free position in such a pair, so software sends no INSERT or full MODIFY to
the profile between emptying a pair and binding it.

A rule whose shadow record was lost (section 11.6) is never moved. When the
chain of the chosen side holds such a rule, or the shadow record of its free
position is damaged or still reads as valid, the other side is used. When
neither side can be used, the command answers LOST_RECORD and changes
nothing.

Each move sends three tokens: an action write to the free position, one
column write that carries both rows of a wide rule, and a valid swap that sets
the free position and clears the old one. The shadow record of the free
position, the rule ID map entry, the priority index entry and the free bitmap
are written while these tokens are sent, and the old record is then marked
stale. The record of the rule that moves next is read while the move before it
sends its tokens. Before the first move, the records of the whole chain are
checked at one read per cycle, so that a command refused for a lost record
changes nothing. A record lost after these checks stops the chain before its
rule, when the read made for that rule's move finds it. The moves already
made stay, which changes no rule, order or lookup answer, and the command
answers LOST_RECORD with MOVES 0, as every refused command does (section 9.2).

The column write gives every stage of each row the slot's new stride and its
old stride, and the stage derives the bits it changes from the two. Values are
sent with their wildcard bits cleared. The old stride is that of the record at
the free position. An empty record stands for a slot whose bits are all 0,
which the token marks by clearing the row's old-live bit. A free position
whose record is in the unknown state (section 11.6) holds bits that no record
describes. It is written with one read-verified column write per word instead,
each carrying the new bit of every stage, and its valid bit is set after the
last of them. An insert or move into such a position sends 18 tokens, and the
16 column writes each need a slot with no lookup (section 11.3).

A chain move takes 4 cycles from one valid swap to the next while the slot
stream accepts a token in every cycle and no rebuild holds the shadow port,
against a limit of 8. An insert that needs *m* moves completes about
55 + 5.5 *m* cycles after its first command beat, which counts one check read
and one move for each rule on the chain. The longest chains of the update
engine's unit test are listed below (``make test TESTS=ue``, small build). The
test fails when two moves of a chain are more than 8 cycles apart.

=======================  =====  ====================  ===============
Profile                  Moves  First beat to         Cycles per move
                                completion (cycles)
=======================  =====  ====================  ===============
Narrow, one pair         63     393                   4
Wide, one pair           31     223                   4
Narrow, two pairs        127    747                   4
=======================  =====  ====================  ===============

10.4 Restoration
----------------

The block keeps at least one free position in every aligned block of 16 slots
of a profile's positions (every row in the proof build), as far as the
profile's fill allows, so that an insert needs at most about 15 moves. When a
block of a row pair that holds valid rules has no free position, the block
takes a free position from the nearest block of the same profile that has two
or more and moves the rules in between by one position each, one move at a
time, until the full block has a free position. When two such blocks are
equally near, the one whose free position is nearer the full block is used. A
restoration move is made exactly like a move of an insert, so lookups see the
same answer before and after it, and it never moves a rule into a row pair
that holds no valid rule. Each restoration move is counted in
``STAT_RESTORE``.

Restoration moves run while no command is being executed. In addition, the
two restoration moves after each command are made ahead of a waiting command,
so restoration keeps pace under a steady command load. A full block is made a
target only while its profile has a block with two or more free positions, so
a profile with at most one free position in every block starts no
restoration. A target that neither side can refill because of a lost record
is not tried again until the next command, and once such a target has been
found, a waiting command is no longer held back. A command therefore waits at
most for the restoration move in progress and the two after the command ahead
of it. The update limit of section 16 includes these waits.

Commands run between restoration moves, so a command can change or delete a
rule that restoration planned to move. The record of the rule that the next
restoration move takes is read during the move before it, and the move checks
that its source slot still holds that rule. When no command has run since the
last move, the next move takes its rule from that read and its old bits from
the slot the last move left, and sends its tokens without another read. Such
moves follow each other every 5 cycles. After a command, the next move reads
its free position and its rule again, and the plan is dropped when the rule
read is not the one the earlier read found. A command that writes a record
between the walk's free position and its target block ends the plan, and
restoration plans again from the new state. A rule deleted between two
restoration moves is therefore never copied back, and an action changed by an
action-only MODIFY is the one that moves with the rule.

On an idle table restoration ends once no full block of a profile can be
refilled from a block with two or more free positions. A plan does not always
reduce the number of full blocks, because a walk that meets the only free
position of a block at the edge of that block takes it over without a move and
carries it on to the target. That block is left full, and the block behind it
gains a free position. The fill alone does not bound the number of such plans,
so the block counts restoration moves and makes at most 4 for each position of
the table after the last command, 16,384 at full size, 512 in the small build
and 64 in the proof build. Restoration then stops until the next command,
which starts the count again. Between two moves, and after the last one,
restoration holds the engine for at most 8 cycles per block of 16 and 4
cycles per position, plus 4,096 cycles for moves that wait for a rebuild of
their row, without completing a move. Restoration therefore always goes quiet
after the last command, and ``STAT_RESTORE`` then stays unchanged.

After a burst of 200 inserts at one priority into one place of a profile
filled to 80% (one tenth of the positions in the small build), restoration
went quiet as listed below. Each run binds every pair to the profile and keeps
the slot stream always ready. Every case is ``sim +burst_only`` of the unit
test's small build or its full-size build (``ue_full``), and the narrow small
case is also part of ``make test TESTS=ue``.

=====  ======  =========  =======  ===========  ===========  ===============
Build  Width   Positions  Inserts  Full blocks  Restoration  Last move after
                                   after them   moves        last completion
=====  ======  =========  =======  ===========  ===========  ===============
Small  Narrow  128        12       3            47           294 cycles
Small  Wide    64         6        1            5            40 cycles
Full   Narrow  4,096      200      62           16,384       89,100 cycles
Full   Wide    2,048      200      62           16,384       91,358 cycles
=====  ======  =========  =======  ===========  ===========  ===============

The full blocks after such a burst form a run, and each is refilled from a
block beyond those refilled before it, so the moves needed grow with the
square of the run's length. At full size the bound ended restoration with 22
of the 62 full blocks still full at both widths, although other blocks held two
or more free positions. They are refilled after the next command.

The update engine's unit test measures the update time under the load of
section 16 with the slot stream always ready. One profile is bound to every
pair and filled to 90% with its free positions spread evenly and its
priorities spread over the whole 16-bit range. It then takes INSERT, DELETE
and full MODIFY commands with random priorities and rule IDs, spaced
uniformly from 0 to 850 cycles, once narrow and once wide. The test fails
when a command completes more than 850 cycles after its first beat.
``make test TESTS=ue`` runs 400 commands per width on the small build, and
``sim +load_only +load_updates=2000 +seed=N`` runs 2,000 on any build. The
results are listed below.

=====  ========  ======  ========  ========  ========  =============  ===========
Build  Commands  Width   Worst     Mean      Over 850  Longest chain  Restoration
                         (cycles)  (cycles)            (moves)        moves
=====  ========  ======  ========  ========  ========  =============  ===========
Small  400       Narrow  207       64        0         15             2,007
Small  400       Wide    224       67        0         22             1,264
=====  ========  ======  ========  ========  ========  =============  ===========

The 2,000-command runs on seeds 1 to 4 have not been made since a move was cut
to three tokens, at either size. The wide profile of the small build has only
four blocks of 16, so its chains are longer than the full-size table gives.

In a directed case of the unit test (``make test TESTS=ue``, small build), two
inserts sent back to back into two neighbouring full blocks, with one free
position in every other block, each moved 15 rules and completed 128 and 258
cycles after their first beats.

11. Updates, errors and repair
==============================

11.1 Update visibility
----------------------

Every change to a table read by lookups enters the lookup pipeline as a token
in one slot, and takes effect at every table when that slot passes it. A
lookup sees the tokens of every earlier slot and not the token in its own
slot, so it sees each update either entirely or not at all. An insert writes
the rule's action, then its key bits, then sets its valid bit.

The key bits of a slot are written by one column token, which writes the
slot's bit in all 16 words of every stage, in both rows of a wide pair. The
token carries the slot's old stride in each stage, taken from its shadow
record, so the block updates the check bits of every word whose bit changes
without reading the words. An empty record stands for array bits that are
all 0, as after initialization and after the slot of a lost record has been
cleared. An insert into a slot that has never held a rule therefore leaves
every word with valid check bits, and no read or scrub of those words finds
an error. A delete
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

The table gives the full-size widths. The array and valid words hold one bit
per slot (at most 64 in a valid word), and a rule ID map entry holds a
position and the in-use bit, so in the small build these words have 32, 32
and 8 data bits.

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

The pair bindings are held twice with the code of the table above: once by
the update engine, where ``BIND[p]`` and placement read them, and once at the
entry of the array pipeline, where lookups read them. Both copies are checked
on every cycle, so a scrub pass does not visit them, and each copy is rebuilt
from the other (section 11.5). The result buffer carries no check bits in the
current build, and an upset in it is neither corrected nor flagged.

Errors in the array, the valid matrix and the action table are reported
under their own tables, and errors in the configuration registers, the action
staging register and the pair bindings under the configuration table
(section 13.6). Errors in the rule shadow, the rule ID map, the priority
index, the row bounds and the free bitmaps are reported under the rule
shadow, the rule ID map and the priority index tables (section 11.6).

11.3 Scrub and write-back
-------------------------

The scrubber starts a pass over every table once per scrub interval
(``SCRUB_IVL`` cycles, section 13.8). A pass reads the array
word addresses from 0 to 15, then the action table positions from 0 to
4,095, and has the shadow side read every word of the rule shadow, the rule
ID map, the priority index, the row bounds and the free bitmaps. An array
scrub read covers one word address in every row and stage, and also checks
one valid word of every row (valid word *w* mod 4 for array word *w*). A pass
ends when all three walks are done, and ``SCRUB_PASSES`` counts it.

The interval is timed from the end of initialization, and its timer runs only
while ``CTRL.SCRUB_EN`` is set. A pass that comes due while one is running
starts when that one ends, and an interval of 0 or 1 runs passes back to
back. The timer is compared with ``SCRUB_IVL`` in every cycle, so a new
value applies at once, counted from the start of the last pass (or from the
end of initialization), and a value already exceeded starts a pass in the
next cycle. Clearing ``SCRUB_EN`` starts no new pass, and a
pass in progress runs to its end.

Every array and action scrub read needs an empty slot. With a lookup in every
slot, a read waits 8 slots and the cycle it forces reaches the slot scheduler
4 cycles later, so reads are taken 13 cycles apart and the array and action
walks of a full-size pass take about 53,500 cycles. Because the interval is
timed from one pass start to the next, a word is read again at most
``SCRUB_IVL`` cycles plus the length of a pass after its previous scrub read.
At the stated load (297.6 Mpps of lookups and 1 million updates per second) a
full-size pass takes at most 65,000 cycles, which keeps this time within
425,000 cycles (1 ms) at the reset value of ``SCRUB_IVL``.

Every read of the array, the valid matrix or the action table, by a lookup or
by the scrubber, reports a corrected or uncorrectable error with its word, its
syndrome and, for a single-bit error, the bit and its corrected value. A
lookup reads the word its key selects in every row, including rows of other
profiles, and reports their errors too. Only the rows of its own profile
decide its result and its FAIL result (section 7.2). The
reports enter a pending-error table of 8 entries keyed by table and log
address (section 13.6). A report of a word that holds an entry is merged into
it, so a word read by many lookups is logged and counted once and written
back once. A report of a new word takes a free entry and is logged and
counted. A single-bit error is then written back with a SEC write-back token,
which sets the bit to its corrected value in slot order and takes the first
call of the scheduler after repair tokens. A token that the repair engine has
offered to the scheduler waits, unchanged, until the scheduler takes it, so a
repair token that arrives while a write-back waits goes after it. A
double-bit error is handed to the rebuild engine instead. A single-bit entry
that sees a double-bit error in its word is logged and counted again, as a
double-bit error, and goes to the rebuild engine without its write-back, or
after it when the write-back was already offered. An entry is freed 128
cycles after its
write-back was taken or its rebuild ended, so reads already in flight merge
into it. The shadow side corrects and rebuilds its own words (section 11.6),
and its reports enter the table only to be logged, counted and merged. An
entry made for one is freed 128 cycles after its last report, so a
double-bit report of a word whose single-bit report made the entry starts
the 128 cycles again.

The array passes on at most one report per cycle. The reports of the stages
and the valid matrix of a row are taken in round-robin order, starting after
the one taken last, and the reports of the rows are taken the same way. A
report that is not taken is found again by a later read. A stage or row that
reports in consecutive cycles is taken before any other is taken twice, so a
word that every lookup reads cannot hide the errors of other words.

The table takes one new word per cycle. When the array and the action table
report new words in one cycle, the array's is taken and the action table's is
found again by a later read. A new array or action word that finds all 8
entries in use is counted at once in ``ERR[t].SEC`` or ``ERR[t].DED`` but gets
no entry and no log entry. It is counted as a dropped log entry in
``LOG_STATUS`` and sets ``IRQ_RAW.LOG_OVERFLOW``. A read of the word that was
refused last is not counted again while the table stays full, but a word
refused before another one was refused can be counted once more by each later
read that finds the table full. When a later read finds the word with an
entry free, it is logged and counted once more, and written back or rebuilt.
The refused word also starts an extra walk of the 16 array word addresses,
which does not count as a pass, as soon as any array walk in progress ends.
An error therefore always raises its count or the overflow status within
the cycle after its read, and a full table delays its write-back or rebuild
until an entry is freed, at most 128 cycles after the last write-back or
rebuild of an entry ends.

Reports of the shadow side wait in a queue of 4 and are taken, oldest first,
in a cycle in which the array and the action table have nothing new to log. A
shadow report of a new word that finds all 8 entries in use waits at the head
of the queue until an entry is free. While the queue is full the shadow side
holds the report it has passed on in its output register, and passes on no
other report until the queue takes it, so no shadow report is lost between the
shadow side and the table. A single-bit error is written back, and a lost
record or damaged row bound or free bitmap word is marked, when its report is
passed on to that register, because from there it is always taken.

The write-back of a single-bit error is dropped when a write to its word
enters the slot stream before the write-back is offered to the scheduler,
because the corrected value it carries may be out of date. The writes that
count are a column write or repair write of the array word, a valid set,
clear or repair in the valid word, and an action write of the position. A
write of the whole word has already repaired the error, and an error left in
place by a write of other bits is found again by a later read and logged
again. An offered write-back is sent. It waits only while overdue update or
bubble tokens, or the empty slot after an array injection, go first. A write
that entered between the read and its report, or that enters while an
offered write-back waits, is not seen, and the write-back then leaves at most
one wrong bit, which the next read corrects.

Array and action table scrub reads, injections into those tables, and column
writes over a slot whose old contents are unknown (a lost record, section
11.6) need a slot with no lookup. When such a token
has waited 8 slots, the block holds ``s_lk_tready`` low for one cycle to make
one. An array injection needs two empty slots in a row (section 11.4), so for
it the block holds ``s_lk_tready`` low for two adjacent cycles. A single forced
cycle comes at least 8 cycles after the start of the previous forced cycles,
or 16 when those were a pair, and a pair comes at least 16 cycles after it.
No 16 cycles therefore hold more than two forced cycles, and no 8 cycles hold
two unless they are the adjacent pair. The count of slots waited advances on
every slot, whether or not a lookup is offered, so a forced bubble can fall in
a cycle in which no lookup was offered. ``STAT_BUBBLES`` counts every forced
cycle, two for a pair.

A token of the update engine takes a slot within 4 slots of being offered, or
within 6 when an overdue array injection takes the slot and holds the next one
empty. A read-verified column write is the exception, because it takes only a
slot with no lookup. Once it has waited 4 slots, it takes the first empty slot
ahead of repair writes and SEC write-backs. When it and a scrub read or a
single-slot injection have both waited their limits for the same empty slot,
the two take such slots in turn, the column write first after reset.

11.4 Error injection
--------------------

The injection registers flip one or two chosen bits of one code word, data or
check bits, without updating its check bits. An injection into a table read by
lookups enters the pipeline as a token and takes effect in slot order against
the writes around it. A write to the same word in an earlier slot is applied
first and the injection flips bits of the written word. A write in a later
slot replaces the bits it writes. An injection into a word that is being
written in the same slot is applied after the write.

An injection into the array, the valid matrix or the action table is sent as
a token in a slot with no lookup. An array injection is sent only in an empty
slot whose next slot holds no lookup either, and that next slot carries no
token. The injection starts to wait in the cycle after the write of
``GO``, or when a scrub read that was already waiting for an empty slot has
taken one. When it has waited 8 slots without such a pair, the block forces
two adjacent empty slots for it (section 11.3). The array stage flips the
stored bits in the injection's own slot without reading the word, so every
read of the word from the next slot on sees them, whatever tokens or lookups
follow. Injections into one stage may be made in any slots.
An injection into the rule shadow, the rule ID map or the priority index,
including the row bounds and free bitmaps, is made by the shadow side.
It reads a shadow record or map entry and writes it back with the bits
flipped, and when any other write of the word, a command's or a write-back,
lands between the two, it discards its copy and reads the word again, so the
bits are flipped in the word as that write left it.

An injection into a pair binding flips bits of the chosen copy (section 13.7)
in the cycle after the write of ``GO``. In the lookup copy it takes effect in
the slot that enters the array in that cycle, after a bind token of the same
pair in that slot.

An injection is done, and ``INJ_CTRL.GO`` reads 0, when its token has entered
the pipeline or the shadow side has flipped the bits. A lookup accepted after
``GO`` reads 0 sees the injected word.

11.5 Configuration protection
-----------------------------

The profile registers, the range checkers, the action staging register and the
pair bindings read by lookups are held with check bits and corrected on use. A
single-bit error is corrected and written back without any effect on results.
A double-bit error in a register of profile *p* marks *p* as damaged. One in a
range checker or in the binding of any pair marks every profile as damaged,
because any profile may use range bits and the rows of a damaged pair are
unknown. Every lookup of a damaged profile returns the fail-safe action with
the error flag until the damaged word is rewritten. The mark applies to every
result formed while it is set, so a lookup accepted before the error arose can
also return the fail-safe action. Reads return the corrected value.

A register is rewritten by a write with every byte strobe set (byte 0 is
enough for a profile control register), because a write with a strobe low
keeps the damaged bytes. A damaged binding in the lookup copy is rewritten by
the update engine, which sends its own binding of the pair again as a bind
token, with no command and no completion, so the pair need not be emptied. The
damage mark stays set for 128 cycles after the rewrite, and for a register the
write response is held until it clears, so a lookup that read the damaged
value is never answered without the flag. While the control register of a
bound profile is damaged, a rewrite is refused only when it sets KTYPE to 3,
so the register can always be repaired. A double-bit error in the action
staging register affects no lookup (section 13.5). While the fail-safe action
register of a profile holds a double-bit error, a FAIL result of that profile
carries the stored value uncorrected, with FAIL and ERR set.

The engine's copy of the bindings is corrected the same way. A single-bit
error is written back, and a double-bit error is rebuilt from the lookup copy
of the pair one cycle after it is reported. Until then ``BIND[p]`` and
placement read the lookup copy, so no command sees the damaged value, and no
lookup is affected. While a bind token of the pair has not yet reached the
array entry, the lookup copy still holds the old binding, so the rebuild
waits until the token has been applied. Both copies report under the
configuration table, the lookup copy first when both report in one cycle,
and an error that waits is reported in a later cycle.

A double-bit error in both copies of one pair at once is rebuilt from the
rule shadow by the rebuild engine. It holds both rows of the pair as a
rebuild holds its row (section 11.6) and reads the shadow record of every
slot of both rows. The valid records give the profile and the width of the
pair, and stale, empty and lost records are passed over. A bind token with
that binding then rewrites the lookup copy, and the engine copy is rebuilt
from the lookup copy as above. The rows are released once the scheduler has
taken the token. ``STATUS.REPAIR`` is set while the records are read. The
reads take the cycles of each bank that rebuilds of rows leave free. At full
size, with a rebuild of the other row of one of the two banks running and the
update engine asking for the shadow port in every fourth cycle, the token
was sent 711 cycles after both copies were damaged (``make test
TESTS=sr_rbd``).

A pair with no valid record, or whose valid records disagree, is not
rebuilt, because its binding is then not held anywhere in the block. Each
loss is read once. The lookup copy keeps every profile damaged and the
engine does not resend the pair, until a BIND command rewrites both copies,
which the engine accepts only while the pair holds no valid rule, or until
the block is reset.

11.6 Rebuild
------------

A double-bit error in an array word, a valid word or an action word is
rebuilt from the rule shadow. The rebuild engine holds four rebuilds at a
time. Each rebuild covers one row and up to four words of it, and its number
(0 to 3) is the reason it sets in the row's repair flag. Reason 4 marks a row
whose error waits for a place, and reason 5 a row left with a lost shadow
record. The repair flag of a row holds one bit for each reason, and the row
stays marked while any of them is set.

A rebuild runs in the following order:

1. For an array or valid word, a flag token sets the rebuild's reason, so
   every lookup of a profile that includes the row returns the fail-safe
   action with the error flag. The token is sent when the error is handed to
   the rebuild engine, so unless the pending table was full (section 11.3),
   every lookup of such a profile accepted after the result of the lookup
   that found the error is flagged.
2. The rebuild waits until the update engine has finished the slot it is
   writing in that row, with its action, every column, its valid token and
   its shadow record. The engine then starts no write in the row until the
   rebuild releases it, so a command on a rule of that row waits for the
   rebuild.
3. The shadow records of the row are read, one read per cycle except the
   cycles in which the shadow port serves the update engine. An array word
   needs the record of every slot of the row, a valid word the records of its
   64 slots and an action word the record of its own position, and slots that
   no open word needs are skipped. A record holds all 48 strides of its slot,
   so each read serves every open word of the row that needs it, in any stage
   and in every rebuild of that row. An array or valid word found after the
   reads of its row have started opens a rebuild of its own, which shares
   the reads from then on, so that it never delays the words found before
   it. An action word still joins a rebuild of its row until it sends.
4. Each word is written with one token: a repair write for an array word,
   whose 256 bits and check bits are held beside the slot stream until the
   token has passed its stage, a valid repair for a valid word, and an action
   write for an action word.
5. A flag token clears the reason, and the row is released.

The rebuilt words are given below.

=============  ==============================================================
Word           Contents
=============  ==============================================================
Array          Bit *s* is 1 when the record of slot *s* is valid or stale and
               its stride in the word's stage matches the word address. An
               empty, unknown or lost record gives 0.
Valid          Bit *s* is 1 when the record of slot *s* is valid and not lost
Action         The action and rule ID of the record at the position
=============  ==============================================================

The shadow records are held in eight banks at full size, and row *r* is read
from bank *r* mod 8 (*r* mod 4 in the small build and *r* mod 2 at the proof
size). A bank holds rows *r* and *r* + 8 at full size and reads one of them
at a time, the row of the oldest rebuild first. When the pass over one row
reaches its last slot while the other row of the bank waits, the bank turns to
the other row and later resumes the first at slot 0. No word therefore waits
for more than 512 reads of its bank after its error.

The cycles of a bank are given out in the order of the table below. The update
engine's requests enter the shadow port through a register and wait in a
queue of 4, so each engine access takes one cycle more than the port itself.

=============================  ===============================================
Use of a bank cycle            Share while a rebuild reads the bank
=============================  ===============================================
Write-back of a corrected      One cycle for each record that the engine, the
record, or unknown mark        scrub or a map scan reads with a single-bit
                               error, and for each lost record marked unknown
Update engine                  One cycle in four, and every cycle that the
                               rebuild does not ask for
Rebuild                        The other three cycles in four
Rule ID map scan               Cycles that no rebuild asks for
Shadow scrub and injection     Cycles that nothing above asks for
=============================  ===============================================

A corrected record read by a rebuild that still asks for the bank is neither
reported nor written back, so the rebuild's own reads cause no write-back. A
later read of the record by the scrub or the engine finds and corrects the
error again. A record that the engine reads with a single-bit error is
written back in the next cycle of its bank, which the rebuild loses. A
rebuild therefore reads 3 slots in every 4 cycles, less one cycle for each
such write-back, so 256 reads take 342 cycles and the 512 reads of both rows
of a bank 683 cycles, plus the write-backs.
Each shadow access of the update engine waits at most 4 cycles longer than it
would without the rebuild, so an insert of *m* moves whose chain lies in a
bank under rebuild takes up to 3 (*m* + 1) cycles longer.

A rebuild ends within 850 cycles of the first read that found its error while
at most four rows hold errors, in any banks and with rows *r* and *r* + 8 of
one bank among them. An array or valid word that finds all four places taken
sets reason 4 of its row at once with a flag token, so the row answers with
the fail-safe action from then on. Reason 4 is cleared after the rebuild that
takes the word has set its own reason. Each of the four open rebuilds ends
within 850 cycles of its error and a rebuild that meets a lost record frees
its place, so the error of a fifth row waits at most 850 cycles for a place
and its rebuild ends within 1,700 cycles of its error. Further rows take the
places in the order their errors arrive.

The time from the first read that found an error to the clearing of its
reason was measured at full size with every error handed to the rebuild
engine in one cycle (``make test TESTS=sr_rbd``). The update engine asked for
the shadow port in every fourth cycle, and in each case its first 16 reads of
every bank found a single-bit error whose write-back took the next cycle of
the bank from the rebuild. In the cases marked as a free port it asked in no
cycle. Rows *r* and *r* + 8 sit in one bank, and the rows of one parity are
rows 0, 2, 4 and 6, which sit in four banks. The test fails a rebuild that
takes more than 850 cycles, or more than 1,700 for the fifth row of the two
cases that have one. The results are listed below.

=================================================  ==========================
Errors found together                              Longest time (cycles)
=================================================  ==========================
Four rows of four banks, two words in one row      436
Array words of both rows of two banks              785
Array words of both rows of one bank, a valid      728
word and an action word of two more rows
Three rows, two of them in one bank                727
Four rows, two of them in one bank                 727
A word of row *r* joining at its last slot, row    727
*r* + 8 waiting
Seven words of one row, in two rebuilds            491
Three rows of one parity, free port                392
Three rows of one parity                           498
Four rows of one parity, free port                 447
Four rows of one parity                            554
Both rows of two banks, then a fifth row in a      809
third bank
Rows *r* and *r* + 8 and two more rows, then a     768
fifth row in the bank of one of the two
Five rows of five banks, the fifth waiting         771
A row behind four rows left with lost records      390
Lost records of two deleted rules in one row       386
=================================================  ==========================

In the same test, random errors of up to six rows at a time, which queue for
the four places, took up to 825 cycles.

``STAT_RBD_MAX`` holds the longest time from the first read that found an
error to the end of its rebuild.

A double-bit error in a shadow record loses that rule's source. The error is
logged with its row parity, record and word and sets
``IRQ_RAW.SHADOW_LOST``. Only DELETE and full MODIFY of the rule are accepted
from then on (section 9.3). A rebuild whose pass meets a lost record of a
valid rule writes its array and valid words with the bit of the lost slot as
0 and valid check bits and reports them rebuilt. It then sets reason 5 of the
row, clears its own reason and frees its place, so lost records never hold
back the rebuild of another row. An action word whose own record is lost is
not written and keeps its error.

A lost record at a position that holds no valid rule, such as the slot of a
deleted rule, does not keep its row marked. The rebuild writes the bits of the
slot as 0 and clears its reason as usual. The first read of such a record by
a rebuild of a row, by a rebuild of a placement word (below) or by the shadow
scrub rewrites it in a later cycle of its bank with the unknown state, every
other field 0 and valid check bits. Reads for error injection and for a rule
ID map scan do not, and any write of the record after the read cancels the
rewrite. A position holds no valid rule when the record's meta word reads
clean with a state other than valid, or, when the meta word is lost too, when
the occupancy bits of the position and of the even row of its pair are 0 and
their words clean. The even row is read as well because the odd row of a wide
pair keeps no occupancy bit. No rebuild is started for a lost record alone,
so a lost record that no rebuild reads is rewritten by the next scrub pass.
The free bitmaps, the occupancy, the priority index and every
rebuild treat an unknown record as free and not valid. Its array bits are 0 in
the words that were rebuilt and unknown in the others, so the update engine
writes the columns of such a slot only with read-verified column writes.

A DELETE or full MODIFY of a rule whose record is lost rewrites the old slot
of the rule once its valid bit has been cleared, by the DELETE or by the valid
swap of the MODIFY. The slot is cleared in both rows of a wide rule and in its
own row of a narrow one. Each of the 16 words is written with one read-
verified column write, which reads the word in a slot with no lookup (section
11.3), takes the old bit of the slot from the corrected word, sets the bit to
0 in every stage and updates the check bits when the bit changes. The record
is then written as empty with all key bits 0, which matches the cleared
columns, so a later INSERT into the slot needs no read. When the last of these
writes has entered the slot stream, the rebuild engine is told which rows held
a lost record that was rewritten. A row with reason 5 then gets a check pass,
which takes a free place, holds the row as a rebuild does and reads every
record of the row. Reason 5 is cleared when the pass meets no lost record and
stays set for the next rewrite otherwise. A rebuild of an array word of the
row that meets no lost record clears it the same way. The completion of the
command does not wait for the rewrite, but the next command starts only after
it, and the rewrite waits for a rebuild that holds the row like any other
write.

The shadow side corrects its own tables. Every read of the rule shadow, the
rule ID map or the priority index, by the update engine, by a rebuild or by
the scrubber, corrects a single-bit error and writes the corrected word back
in place, unless the word was written after the read. The row bounds and the
free bitmaps are checked on every cycle and written back the same way. A
corrected or uncorrectable word is reported by the read that finds it, at most
one word per record, and logged in the format of section 13.6. The shadow side
passes on one report per cycle for each of its sources (each record bank, the
rule ID map, the priority index, the row bounds and the free bitmaps), and a
report that finds the previous one of its source still waiting is dropped. A
single-bit error is written back only when its report is passed on, so a
dropped report leaves the error for a later read to find. A report of a
record that a rebuild read is dropped this way while the rebuild still asks
for the bank. The rule ID map
keeps up to two corrected entries waiting for a free cycle of its port, and a
single-bit error of a third entry read while both wait is dropped the same
way. A load of an index row that finds several damaged entries reports one
of them, a double-bit error first, and writes back only the entry it reports.

A lost record is reported by the first read that finds it and is then marked.
Later reads of a marked record, by the update engine, a rebuild or the
scrubber, still return it as lost but report nothing, so its error is counted
and logged once and sets ``IRQ_RAW.SHADOW_LOST`` once. A report dropped inside
the shadow side clears the mark again. Any write of the record clears the
mark, so a double-bit error that the write left in a word it did not cover is
reported again by the next read, and so is a later one. A damaged row bound is
also reported once, until it is rebuilt or written. A damaged free bitmap word
is reported once until it is rebuilt, because an engine write of one of its
bits leaves the other bits as they were.

A double-bit error in a priority index entry, a row bound or a free bitmap
word is rebuilt from the shadow records, reading one record for an index
entry, the slots of the row for a row bound and the 64 slots of the word for
a free bitmap word. A double-bit error in a rule ID map entry is rebuilt by a
scan of every shadow record, which reads all eight banks at once in the
cycles that the rebuilds of rows leave free. The entry is written with the
position of the valid record that holds the rule ID (the even row for a wide
rule), or as unused when there is none. A rebuild of an index entry, a row
bound or a map entry is dropped when the update engine writes that word
first, and the sweep of a free bitmap word starts again when the engine
writes a bit of it. An index entry or map entry that stays damaged for more
than 128 cycles, because its rebuild meets a lost record or a map rebuild
takes longer, is logged again by a read after its pending entry has been
freed.

The rebuilds of index entries, row bounds and free bitmap words need only the
meta word of each record. A record whose key words are lost and whose meta
word reads clean is used as read, and a record whose meta word is lost at a
position that holds no valid rule counts as empty. A lost meta word at a
position that may hold a valid rule leaves a row bound or index entry
unwritten, because the rule's priority is then known nowhere, and the word
keeps its error. Its rebuild is not tried again until a lost mark of its
slots is cleared, the engine writes the word, or a free bitmap word of its
pair is rebuilt. A free bitmap word over such a record is rebuilt from the
rule ID map instead. Every map entry is read, one in each cycle that the map
port has free, and bit *p* of the word is set when an in-use entry without
error holds position *p* (the even row for a wide rule). Bits that the engine
writes from the start of the sweep to its write keep the engine's value,
because every map change is followed by the engine's occupancy write of the
positions it moves. A map entry with a double-bit error ends the sweep
without a write, and the word waits until a map entry is written whole or a
lost mark of its slots is cleared. While the sweep runs, the word counts as
waiting on a lost record.

A placement word over lost records of positions that hold no valid rule is
therefore rebuilt within a bounded time. The times from the later of the
word's error and the record's loss to the rebuilt word were measured in the
``sh_port`` unit test (``make test TESTS='sh_port sh_port_small'``) with the
map port free, and are listed below. The
sweep reads 4,096 map entries at full size and in the small build and 16 in
the proof build. Each engine access of the map port delays it by one cycle,
about 3 accesses per command, so at the update load of section 16 it ends
within 4,400 cycles at full size.

==============================================  =========  ==========
Word and lost record                            Small      Full size
                                                (cycles)   (cycles)
==============================================  =========  ==========
Free bitmap word, key word lost                 40         72
Row bound, meta word lost, free position        40         264
Row bound written as unknown                    39         263
Index entry, meta word lost, free position      8          8
Free bitmap word, meta word lost, free or       4,140      4,172
valid position (map sweep)
==============================================  =========  ==========

Damaged map entries wait for their scan in a list of four rule IDs. The list
is kept apart from the queue of four rebuilds of index entries, row bounds and
free bitmap words, so a full queue never loses a map entry. One scan serves
every rule ID on the list when it starts, and a rule ID listed while a scan
runs waits for the next scan. The rebuilds of the queue go before a waiting
scan. A damaged entry read while the list holds four other rule IDs is not
listed by that read. Any later read lists it, such as the read of the next
scrub pass. A command whose map read found it holds its answer until the rule
ID has been listed.

A command on a rule ID whose map entry is damaged waits for the scan. The
shadow side holds its answer to the command's map read until the rule ID
leaves the list and then answers with the rebuilt entry. A map entry that
stays damaged, because its scan met a lost record, makes commands on that
rule ID answer LOST_RECORD (section 9.3).

A write of a listed entry by the update engine, such as the map write of a
move, leaves the entry whole and takes it off the list. The scan then never
writes that entry, so it cannot write back a position that the move has
changed, and a command that waits for the scan is answered with the entry
the engine wrote. The move's write is not held until the scan ends. The final
entry is the move's position in every order of the two, and the entry is
whole from the move on. The ``sh_port`` unit test checks five orders: the
move while the rule ID is listed and its scan has not started, during the
scan's reads, in the cycle of the scan's own write, after the scan, and while
a command on the rule waits for the scan.

The scan is not read by lookups and has its own bound, outside the 850 cycles
of the words that lookups read. At full size it reads the 512 records of each
bank in the cycles that the bank has free. In a bank under rebuild the
rebuilds take three cycles in four and the update engine the fourth, so the
scan can wait 683 cycles for the reads of rows *r* and *r* + 8 and then take
683 cycles for its own reads while the engine takes its share. A command whose
map read found the damage is answered within 1,500 cycles of the read while
at most two rows of each bank rebuild and no rebuild of the queue waits, and
within the time of one more scan when its rule ID was listed while a scan
ran. The test fails an answer later than this bound. The times below were measured
(``make test TESTS=sh_port``).

================================================  ==========================
Reads running beside the scan                     Answer after (cycles)
================================================  ==========================
None                                              521
Rebuilds of two rows in two banks                 772
Rebuilds of rows *r* and *r* + 8 of one bank      1,028
Rebuilds of rows *r* and *r* + 8 of one bank,     1,369
engine reads of that bank
================================================  ==========================

In the same test a damaged entry found while the queue held four row bound
rebuilds behind a fifth was listed at once. Rebuild reads held every bank for
its first 60 cycles, and its command was answered after 1,881 cycles, once
the five rebuilds of 256 reads and the scan had ended. A fifth damaged entry, found by a scrub read while four others were
listed, was listed by its command once the first scan had ended, and the
command was answered after 1,094 cycles.

Placement never reads a damaged word of the priority index, the row bounds or
the free bitmaps. Every command starts with a read of the rule ID map, and the
shadow side holds its answer. During the hold it loads each index row once,
one row per cycle, through the row register that placement uses, so that a
damaged entry is found and its rebuild queued. It then waits until no row
bound or free bitmap word is damaged and no rebuild of an index entry, a row
bound or a free bitmap word is queued or running, and repeats the row loads if
they found a damaged entry. With no damage the answer comes later than the
read itself would by the number of rows plus 4 cycles (8 cycles in the small
build, 20 at full size). Words whose rebuild waits on a lost record are not
waited for, so that the command that rewrites the record can run, and a
command whose placement would read one is refused (section 9.3, check 7).
The rebuilds of these words read the records
through the shadow port and never wait for the update engine, so the hold
always ends. A row bound that the update engine writes after moves, from an
index row whose load found a damaged entry, is rebuilt from the records, and
the next answer waits for that rebuild. The engine computes a row bound from
the row's free bitmap word and index entries only once they read whole, which
adds at most one rebuild time, and a bound written while a free bitmap word of
its row is damaged is rebuilt from the records as well. When the row's free
bitmap word, or the index entry of the row's first or last rule, waits on a
lost record, the engine writes the bound as unknown instead. An unknown bound
reads as damaged, and is neither reported nor logged, until its rebuild or
the engine writes it again.

An error can also arise after the hold and before placement or the move chain
reads the word. Every read of the priority index, the row bounds and the free
bitmaps made by placement and by the move chain therefore carries its own
check result. A double-bit error found by such a read stops the command
before its first token or shadow write. The engine waits until the word's
rebuild ends and then places the command again from the start of placement.
The wait adds at most one rebuild time (section 16) to the update limit, and
a command is stopped this way at most once for each word that is damaged
while it runs. A single-bit error found by such a read is corrected on use,
so placement goes on.

These reads are the row bounds, free bitmap words and index rows of the
profile's rows read by the gap search, the free bitmap words read by the
search for PRED, the free bitmap words of the profile's pairs over which
the chain steps, up to the first move, and the free bitmap words of the pair
of a BIND, which is checked again after the wait. From its first move to its
last, the chain steps over the pairs that held a valid rule when the first
move was issued, so a word damaged after that changes none of its steps. The
wait is a new hold as above, without a rule ID map read: the index rows are
loaded again and the engine waits for every damaged placement word that a
rebuild will clear. A free bitmap word of the profile's pairs whose rebuild
waits on a lost record cannot be read, so an INSERT or full MODIFY that finds
one is refused with LOST_RECORD after the wait, and a BIND that finds one in
its pair is refused with PAIR_NOT_EMPTY (section 9.3). An INSERT or full
MODIFY whose gap search reads a row bound or index entry that waits on a lost
record is refused with LOST_RECORD in the same way. A restoration move is not started while any free bitmap word
holds a double-bit error, including one whose rebuild waits on a lost record,
and commands are not held back for it meanwhile. Restoration therefore stays
stopped until the word has been rebuilt, from the records or from the rule
ID map. Its choice of blocks starts
again after the rebuild.

A scrub pass reads every shadow record, every rule ID map entry
and every priority index entry in cycles that the update engine and the
rebuilds leave free. A pass of the shadow side takes at least 4,096 cycles at
full size and reports its end to the scrubber.

12. Counters
============

12.1 Counting
-------------

Each rule ID has a 64-bit packet counter and a 64-bit byte counter. They are
indexed by rule ID, so a move or a MODIFY keeps them. A result with HIT set
whose action has COUNT set adds one packet and the lookup's LEN (section 7.1).
Miss and fail-safe results are not counted. Every counted hit is taken in the
cycle its result is formed, so hits of one rule on consecutive cycles, or at
any spacing, are all counted. Counters wrap at 2^64.

An INSERT clears the counters of its rule ID in the slot of the token that
sets the rule's valid bit. A hit in that slot or an earlier one counts toward
the old value, and every hit in a later slot counts from zero. No hit of an
earlier rule with the same ID is therefore counted against the new rule, and
no hit of the new rule is lost. The clear also clears the rule ID's counter
error bit (section 12.3). A snapshot of the rule ID written less than one
lookup latency (section 7.3) after the INSERT's completion can be taken
before the clear, and then returns the earlier rule's counts.

After reset the counters are written to zero, one rule ID per cycle, as part
of initialization (section 3.2).

12.2 Snapshots
--------------

Writing ``SNAP_CTRL`` with GO set reads both counters of the rule ID at one
instant and loads ``SNAP_PKT``, ``SNAP_BYTE`` and ``SNAP_STATUS.ERR``. The
instant is the first cycle after the write in which no counted hit reaches the
counters. Every hit is counted exactly once, either in the snapshot values or
after them. With CLEAR set the counters restart from zero at that instant, so
the hits after it make up the next snapshot. GO reads 1 until the values are
loaded, and ``SNAP_STATUS.DONE`` then reads 1. A snapshot waits while every
cycle brings a counted hit. At the line rate of 297.6 Mpps at least 30% of
cycles carry no lookup result.

12.3 Errors
-----------

Each counter is one code word of 64 data bits and 8 check bits (section
11.2). Every read corrects a single-bit error, and the corrected count is
written back with the update. A double-bit error restarts that counter from
zero, and the hit that found the error is counted after the restart. It also
sets the sticky counter error bit of the rule ID and sets
``IRQ_RAW.COUNTER_ERROR``. The error bit is returned in ``SNAP_STATUS.ERR`` by
every snapshot of the rule ID and is cleared by a snapshot with CLEAR and by
an INSERT of the rule ID. The other counter of the rule ID keeps its count.

An error is reported under table 6 (section 13.6) by the first read that uses
the stored count. The log address holds the rule ID in [11:0] and the counter
in [12] (0 packets, 1 bytes), and injection uses the same address with bit
positions 0 to 71. A read whose count is replaced by a newer one in flight
reports nothing, because that newer count is written over the word. Error
events wait in a queue of four per counter. An event that finds its queue
full is counted at once in ``ERR[6]`` and as a dropped log entry in
``LOG_STATUS``, and sets ``IRQ_RAW.LOG_OVERFLOW``, but is not logged. Only
errors in both counters of five
consecutively read rule IDs can fill a queue.

Cycles with no counted hit, snapshot or injection read and rewrite the
counters in turn, one rule ID per cycle, whatever the value of
``CTRL.SCRUB_EN``. Every counter word is read once in every 4,096 such
cycles, well within the scrub interval at the line rate.

An injection into a counter rewrites the word with its current count and the
chosen bits flipped, in a cycle with no counted hit. A hit of the same rule ID
or a snapshot with CLEAR of it within the next 4 cycles writes over the
flipped word, and the error is then never reported. Software avoids the
snapshot case by writing ``SNAP_CTRL`` only after ``INJ_CTRL.GO`` reads 0.

13. Registers
=============

13.1 Access
-----------

Registers are 32 bits wide at byte offsets below 0x10000. Byte strobes apply
to each byte. Unmapped offsets read zero and ignore writes. Writes to
read-only registers are ignored. Bits outside the fields listed for a
register read 0 and ignore writes. Every access answers OKAY except the profile
control and action writes listed in section 13.5, which answer SLVERR. The registers of
a feature that ``FEATURES`` shows absent read zero and ignore writes.

While GO of ``INJ_CTRL`` reads 1, writes to ``INJ_CTRL``, ``INJ_ADDR`` and
``INJ_BITS`` are ignored. While GO of ``SNAP_CTRL`` reads 1, writes to
``SNAP_CTRL`` are ignored.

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
0x0960           STAT_RESTORE         RO      Restoration moves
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
0x0000001F.

The control and status fields are listed below.

=========  =====  ============  ======  ===================================
Register   Bits   Name          Reset   Meaning
=========  =====  ============  ======  ===================================
CTRL       0      SCRUB_EN      1       Run the scrubber
CTRL       1      STATS_CLEAR   0       Write 1 to clear the STAT registers
STATUS     0      INIT_DONE     0       Initialization has ended
STATUS     1      ENGINE_BUSY   0       Set from a command's first beat
                                        until its completion's last beat
                                        is taken, and while update tokens,
                                        restoration's included, wait for
                                        their slots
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

A write that sets KTYPE to 3 answers SLVERR and changes nothing. A write
that changes KTYPE of a profile while its key type is held also answers
SLVERR and changes nothing. The key type of profile f is held in the
following cases:

- while a pair is bound to f,
- by a BIND that names f, from the cycle of its first beat's handshake until
  the cycle before its completion becomes valid, whether or not the BIND is
  carried out,
- by an unbind of pair p, over the same cycles, when f is the profile named
  by the last BIND of p that is still in flight at the unbind's first beat,
  or else when p is bound to f at that beat.

A write is placed by the cycle of its later handshake (address or data). A
write whose later handshake comes before the first beat of a BIND takes
effect first, and the BIND then binds the pair with the new key type. Note
that a BIND completion becomes valid only after the engine has bound the
pair, so the hold of a bind passes to the bound pair with no gap.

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
its other bits read 0. A read accepted in or after the cycle a BIND
completion becomes valid returns the new binding.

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
3    Rule shadow      [23] row parity, [15:3] pair x slots + slot,
                      [2:0] word (key words from 0, meta 7)
4    Rule ID map      [11:0] rule ID
5    Priority index   [11:0] position
5    Row bounds       [16] 1, [21:18] row
5    Free bitmaps     [17] 1, [21:18] row, [1:0] word
6    Counters         [11:0] rule ID
7    Configuration    [15:0] byte offset of the register,
                      [16] engine copy of a binding
===  ===============  ==========================================

Address bits not listed for a table are zero. The row bounds and the free
bitmaps are counted and logged under the priority index, and bits [17:16] of
the address tell the three apart. The record of slot *s* in row *r* is logged
with row parity *r* mod 2 and record *p* x slots + *s*, where *p* is the pair of
the row and slots is 256 at full size and 32 in the small build.

In the configuration table, the action staging register is reported at byte
offset 0x0600. The lookup copy of the binding of pair *p* is reported at the
offset of ``BIND[p]``, and the engine copy at that offset with bit 16 set.

The error log holds 16 entries, oldest first. ``LOG_STATUS`` holds the number
of entries in [7:0] and the number of dropped entries in [31:16], saturating.
``LOG_HEAD0`` holds the table in [2:0], the kind in [3] (0 single, 1 double)
and the syndrome in [15:4]. ``LOG_HEAD1`` holds the address in [23:0]. Both
read 0 while the log is empty. A write to ``LOG_POP`` removes the oldest
entry. The syndrome holds the Hamming syndrome in its low bits and the overall
parity syndrome above it. When several tables report a new error in one
cycle, the lowest-numbered table is logged and the others are counted as
dropped, which sets ``IRQ_RAW.LOG_OVERFLOW``. A new error is logged once, however often it is read, except the
index and rule ID map entries that section 11.6 names. When the log is
full, new entries are dropped and counted and ``IRQ_RAW.LOG_OVERFLOW`` is set.
An error that is counted but cannot get a pending entry or a queue place
(sections 11.3 and 12) is counted as dropped and sets ``LOG_OVERFLOW`` the
same way, so every detected error raises its table's count, and every error
that is not logged raises the dropped count.

13.7 Error injection
--------------------

``INJ_CTRL`` holds the table in [2:0], TWO in [4] and GO in [31].
``INJ_ADDR`` holds the address in the log format. For the configuration
table this is the byte offset of the register as the log reports it (the
``_LO`` offset for a miss or fail-safe action, 0x0600 for the staging
register, the offset of ``BIND[p]`` for the lookup copy of a binding and that
offset with bit 16 set for the engine copy), and any other address does
nothing. ``INJ_BITS`` holds the first bit position in [15:0] and the second
in [31:16]. Bit positions count the data bits first, then the Hamming check
bits in order, then the overall parity bit, and a position past the end of
the code word flips nothing. Writing GO as 1 flips the first bit, and also
the second when TWO is set.

GO reads 1 until the injection is done, which for the configuration table is
the cycle after the write and for the other tables is given in section 11.4.
An address of the array, the valid matrix or the action table with a bit set
outside the fields of its format, or an array stage of 48 or more, names no
word, so the injection does nothing and GO reads 0 at once. An injection into
a table whose feature is absent is ignored and GO reads 0 at once.

13.8 Statistics and scrub control
---------------------------------

The statistics registers are listed below. Each is a 32-bit counter that
wraps, or a 16-bit maximum that saturates at 0xFFFF, and all reset to 0 and
are cleared by ``CTRL.STATS_CLEAR``. A lookup is counted in the cycle it is
accepted. A completion is counted, with its status, its MOVES field and its
update time, in the cycle after the handshake of its last beat. The clear is
placed in the cycle of the later handshake of its register write, and an event
counted in that cycle or later is counted from zero.

==============  ==================================================
Register        Counts
==============  ==================================================
STAT_CMDS       Completions sent
STAT_REFUSED    Completions with a status other than OK
STAT_MOVES      Moves reported in the MOVES field of completions
STAT_UPD_MAX    Largest number of cycles from the handshake of a
                command's first beat to the first cycle its
                completion is valid
STAT_REBUILDS   Rebuilds completed
STAT_RBD_MAX    Largest number of cycles from the first read that
                flagged an error to the end of its rebuild
STAT_BUBBLES    Lookup slots held for maintenance (section 11.3)
STAT_LOOKUPS    Lookups accepted
STAT_RESTORE    Restoration moves, which no completion reports
SCRUB_PASSES    Completed scrub passes over every table
==============  ==================================================

``SCRUB_IVL`` holds the scrub interval in cycles and resets to 360,000
(0x00057E40), which leaves room for the length of a pass (section 11.3).
``STAT_REBUILDS``, ``STAT_RBD_MAX``, ``SCRUB_PASSES`` and
``SCRUB_IVL`` belong to the SCRUB feature.

13.9 Counter snapshot
---------------------

The snapshot fields are listed below. All reset to 0. Their use is described
in section 12.2.

============  =====  =====  ==========================================
Register      Bits   Name   Meaning
============  =====  =====  ==========================================
SNAP_CTRL     11:0   RID    Rule ID
SNAP_CTRL     16     CLEAR  Clear the counters at the snapshot
SNAP_CTRL     31     GO     Write 1 to take a snapshot, reads 1 until
                            the values are loaded
SNAP_STATUS   0      DONE   Values loaded, cleared by a write of GO
SNAP_STATUS   1      ERR    Counter error bit of the rule ID
============  =====  =====  ==========================================

``SNAP_PKT_LO`` and ``SNAP_PKT_HI`` hold the packet count and
``SNAP_BYTE_LO`` and ``SNAP_BYTE_HI`` the byte count. They keep their values
until the next snapshot is loaded, so the halves can be read in any order.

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
                                               or after the snapshot (12.2)
Counted hit and INSERT clear in one slot       The hit counts to the old
                                               value (12.1)
Snapshot and INSERT clear of one rule ID       Done in slot order, the
                                               snapshot taking the first
                                               slot with no counted hit
Counter injection and a hit of that rule ID    The hit's count replaces the
within 4 cycles                                flipped word (12.3)
Injection into a word being written            Slot order (11.4)
Shadow-side injection and a write of its word  The write stands. The bits
                                               are flipped in the written
                                               word, or in the word before
                                               it, which the write then
                                               replaces (11.4)
Set and clear of one valid bit in one slot     The set wins (11.1)
Write to a word whose error awaits write-back  Write-back dropped (11.3)
Bind on a pair with an insert before it        The insert takes effect first,
                                               so the bind is refused
Bind, then a lookup of the old profile         Lookups in slots after the
                                               bind's slot ignore the pair
Delete of a rule, then bind of its pair        No lookup of the new profile
                                               ever sees the deleted rule
Key type write and a BIND of the same profile  Ordered by the write's later
                                               handshake against the BIND's
                                               first beat (13.5)
Command during a rebuild of its row            Waits for the rebuild (11.3)
Command during a restoration move              Waits for the move (10.4)
DELETE or MODIFY of a rule being moved by      Waits for the move, then acts
restoration                                    on the rule at its new position
Action-only MODIFY or DELETE of a rule         Acts on the rule where it
between two moves of one restoration           lies, and restoration plans
                                               again (10.4)
Command on a rule ID whose map entry is        Held until the scan ends, then
being rebuilt                                  done on the rebuilt entry (11.6)
Move of a rule whose map entry is being        The move's write stands and
rebuilt                                        the scan leaves the entry
                                               alone (11.6)
Double-bit error while four rebuilds are open  The row is flagged at once and
                                               waits for a place (11.6)
BIND of an empty pair of a profile under       Restoration never fills the
restoration                                    pair, so the bind is accepted
Two inserts of equal priority                  Order free, given by PRED
                                               (10.1)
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
bits of a rule are stored and matched. READ returns the bits that are not
stored as 0.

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
Rebuild of a double-bit error, up to four    850 cycles
rows at a time
Rebuild of a fifth row's double-bit error    1,700 cycles
Rebuild of a rule ID map entry               Section 11.6
Rebuild of a placement word over lost        Section 11.6
records of positions without a valid rule
Scrub of every word                          1 ms
Initialization                               16,384 cycles
Update in the proof build                    392 cycles
===========================================  =====================

The update limit of the proof build (section 15) was set from an insert time
of 50 + 19 *m* cycles, with its longest chain of *m* = 15 moves (one free
position among the 16 of its pair) and the wait for three restoration moves
of section 10.4 at 19 cycles each. A move sends 3 tokens and takes at most 8
cycles (section 10.3), so the limit is an upper bound.

At full size under the load given above, the worst update measured took
268 cycles from its first beat on narrow pairs, over 5,000 updates in four
runs from their own fills, and 291 cycles on wide pairs, over 6,600 updates
in six runs.
No single run has reached 10,000 updates.

17. Array storage
=================

Each array stage holds its 16 words of 256 bits in registers, with the 10
check bits of each word in registers beside them. The storage has one read
port and two write ports, listed below with the storage of the whole array.

==================  =======================  ===========================
Storage             Organization             Ports
==================  =======================  ===========================
Stage data          768 x 16 x 256 bits      1 read, 1 column write,
                                             1 word write
Stage check bits    768 x 16 x 10 bits       Read with the data word,
                                             written per word
==================  =======================  ===========================

The read port serves lookups, scrub reads and read-verified column writes.
The column port writes the bit of one slot in all 16 words in one cycle. The
word port takes repair writes, SEC write-backs, injections and the zero
writes of initialization. Every write takes effect at the end of its slot's
cycle in the stage, so a lookup in the same slot as a write of its word reads
the word as it was before the write, and the next slot reads it after.

A column write gives each stage of each enabled row the slot's new and old
stride, each as a value and a mask in which a 1 compares the key bit, and one
old-live bit per row. The stage expands them into one new bit and one old bit
per word. Word *w* gets the new bit 1 when (*w* XOR value) AND mask is zero
for the new stride, and the old bit likewise for the old stride, forced to 0
when old-live is 0. The new bits are stored, and the check bits of every word
whose new and old bits differ are XORed with the code column of the slot.
The old stride must therefore describe the slot's bits as stored. A slot
that has never been written since initialization, or whose bits a rebuild
has cleared, holds zeros in every word and is written with old-live 0.

The strides travel to the stages on a lane in each row that narrows by one
payload per stage, because each stage takes its own payload and passes the
rest on. A payload is the stage's key nibble and its new and old stride, 4 +
16 = 20 bits at full size. Counting the row entry register, the lane of one
row holds 20 x 48 x 49 / 2 = 23,520 flops (payload width x *S* (*S* + 1) / 2
for *S* stages), and the 16 rows hold 376,320. The key nibbles take 4,704 of
the flops of each row.

The synthesized cells and areas of the array parts are listed below. They
were measured with ``make synth-row`` on ASAP7, before placement, with the
area mapping of the block synthesis. The stage words are counted with their
column and word ports, their 16-to-1 read select and the 256-bit read
register. The token lane holds flops only, so its area is its flop count
times the area of the one data flop the mapping uses (0.3645 µm²).

============================================  ===========  ============
Part                                          Cells        Area (µm²)
============================================  ===========  ============
Stage words, one stage                        43,118       5,533
Check bits, correction, AND, one stage        9,709        1,126
One stage                                     52,827       6,659
Token lane, one row                           23,520       8,573
One row with its encoder and input registers  2,572,599    329,953
Stages of the whole array (768)               40,571,136   5,113,994
Token lanes of the whole array (16)           376,320      137,169
============================================  ===========  ============


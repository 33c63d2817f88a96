=====================================
Alaotra-BF Formal Verification
=====================================

1. Design
=========

Four units carry SymbiYosys proofs of the properties that simulation finds
hardest to hit: ordering through the output FIFO, one record and one
``line_done_o`` for every line, the firing and commit rules of the scan
sequencer and the bounded progress of its firings, and the commit of the
register file. Each proof lives in
``dv/formal/<proof>/`` as a harness ``tb_formal_<proof>.sv``, a property module
``tb_<proof>_props.sv`` and a file ``<proof>.sby``. The property module holds every property twice: as a clocked
assertion of one expression for the proof (under ``FORMAL``), and as a
concurrent assertion (``ALB_ASSERT``) for simulation, where a bind file
attaches it to the unit inside its own testbench.

The proofs are listed below with their results. The fifo and packer rows are
those of ``make formal`` on release 1.6, whose packer proof includes B-mode
records. The scan rows are those of one run with the progress tasks of
section 4 on a shared machine, where the PDR times varied by about a fifth
between runs. The commit rows are those of release 1.6, whose commit proof
includes the B-mode set. An unbounded result holds for every reachable state.
A bounded result holds for the stated number of cycles after reset. The depth
of a k-induction task is the length of its induction step, and PDR needs none.

.. table:: Proofs

   ======== ================= ====== ============================= =========== ====== ============== =======
   Proof    Unit              Build  Size                          Engine      Depth  Result         Time
   ======== ================= ====== ============================= =========== ====== ============== =======
   fifo     alb_out_fifo      (1)    1,024 words, 2,048 beats      k-induction 10     unbounded      5 s
   packer   alb_line_packer   LARGE  N from 64 to 4,096            k-induction 8      unbounded      < 1 s
   packer   alb_line_packer   SMALL  N from 64 to 4,096            k-induction 8      unbounded      < 1 s
   packer   alb_line_packer   LARGE  N = 64, FIFO of 2,048 beats   BMC         14     14 cycles      20 s
   packer   alb_line_packer   SMALL  N = 64, FIFO of 2,048 beats   BMC         18     18 cycles      41 s
   scan     alb_scan_seq      LARGE  all but member and progress   PDR         none   unbounded      127 s
   scan     alb_scan_seq      SMALL  all but member and progress   PDR         none   unbounded      79 s
   scan     alb_scan_seq      LARGE  member properties             k-induction 4      unbounded      2 s
   scan     alb_scan_seq      SMALL  member properties             k-induction 4      unbounded      2 s
   scan     alb_scan_seq      LARGE  progress properties           k-induction 4      unbounded      10 s
   scan     alb_scan_seq      SMALL  progress properties           k-induction 4      unbounded      13 s
   commit   alb_regfile       LARGE  full, six registers and GAIN  PDR         none   unbounded      107 s
   commit   alb_regfile       SMALL  full, six registers and GAIN  PDR         none   unbounded      110 s
   ======== ================= ====== ============================= =========== ====== ============== =======

(1) The FIFO has no build parameter and no depth parameter, so it is proved at
its real size. Times are wall-clock times of one task. Those of release 1.4
were measured with a load average of 20 to 35 on eight cores, and those of
release 1.5 on a machine shared with other simulation jobs. The commit rows
were measured at a load average of 5 to 14 on eight cores, where the same
proof without the B-mode set took 38 s (LARGE) and 33 s (SMALL). The member
and progress properties of the scan proof are explained in section 4.

The unbounded packer rows prove ``done_in_line`` and ``done_latency`` with the
induction lemmas, and the bounded rows cover every packer property of section
3. Every proof also has a cover task, listed below with the depth it searches.
Every cover property of the harnesses is reached. On release 1.6 the fifo
cover task took under 1 s, the packer cover tasks 2 to 3 s and the commit
cover task 26 s.

.. table:: Cover tasks

   ======== ====== ====== ===========================================================
   Proof    Build  Depth  Deepest cover reached
   ======== ====== ====== ===========================================================
   fifo     (1)    16     ``stall_on_hold_c`` in step 6
   packer   LARGE  20     ``sta_line_c`` in step 17
   packer   SMALL  20     ``sta_line_c`` in step 18
   scan     LARGE  20     ``member_on_due_c`` in step 19
   commit   LARGE  16     ``locked_c`` and the three B-mode lock covers in step 10
   ======== ====== ====== ===========================================================

2. Output FIFO
==============

The harness writes zero, one or two beats a cycle with free data and free
``m_axis_tready_i``, and keeps the writer contract: at most two beats a cycle
and never more than 2,048 beats between write and pop. Beats are numbered in
write order modulo 4,096. The proof tracks one beat whose number is a free
constant, stores its data and ``TLAST`` at the write, and checks them at the
pop of that number. Because the number is free, the result holds for every
beat, and it shows that beats leave in the order written, with none lost or
duplicated. The properties are listed below.

.. table:: FIFO properties

   ======================== ==================================================================
   Property                 Statement
   ======================== ==================================================================
   beat_order               the pop of the tracked number carries the tracked beat
   number_free              a number is never written again while its beat is stored
   no_phantom               ``m_axis_tvalid_o`` only while beats are written and not popped
   pop_rule                 ``pop_o`` equals ``m_axis_tvalid_o`` and ``m_axis_tready_i``
   progress                 a stored beat raises ``m_axis_tvalid_o`` within 3 cycles
   axis_stable              ``TVALID``, ``TDATA`` and ``TLAST`` hold while ``TREADY`` is low
   no_overflow              the RAM pointers never pass each other
   no_underflow             no read is issued from an empty RAM
   hold_behind_output       the hold register is used only behind a full output register
   hold_free_on_arrival     a read never arrives at a full hold register
   no_collision             the RAM never sees a read and a write of one address in a cycle
   ======================== ==================================================================

The induction is closed by lemmas (``*_l`` in the harness) that tie the harness
beat counts to the FIFO pointers and place the tracked beat in the RAM, the
read register, the output register or the hold register.

3. Line packer
==============

The harness plays the scan sequencer and the datapath. A line-first fire
strobe is given only when no line is open, the line metadata is held from that
strobe, and payload words follow from the next cycle with free gaps: SPC words
each in RF mode, 1 to SPC words each in IQ mode up to 2N/D words, and SPC
words each in a Doppler line up to 4C/G words. A Doppler line has D of 4 or 8,
at most 512 cells and a whole number of gates, as the commit check demands. A
compound line is an IQ line with D of 4 or 8, 2 to 16 looks and neither the
Doppler nor the STA flag, and its 2C + M - 1 words come two a cycle, the last
one alone when M is even, as the Doppler processor sends them. A B-mode line
is an IQ line without the Doppler flag, as the commit check demands, and its
payload is counted in bytes. A plain B-mode line sends its C bytes 1 to
SPC / 2 a cycle, and a compound B-mode line sends one byte a cell and then the
two bytes of each phase word, four a cycle with the last two alone when M is
even. The bytes are free data. A
line-first strobe is given only while ``credit_o`` is high, as the sequencer
does. ``pri_late_i`` is free, except that it is low at the last word of a line
with neither the Doppler nor the compound flag and holds still from the last
word to ``line_done_o``.

A line may be an STA line, as the commit check allows it: a transmit mask
that is not empty and holds only rings of the build, exactly one zone that is
neither coded, paired nor inverted, and no Doppler flag. Every strobe of an
STA line carries the STA flag and fires the lowest ring of the mask that has
not fired yet, and the payload starts only after the last ring has fired.
Strobes of other lines carry no STA flag. The properties are listed below.

.. table:: Packer properties

   ======================== ============ =================================================================
   Property                 Result       Statement
   ======================== ============ =================================================================
   done_in_line             unbounded    ``line_done_o`` only while a line is open
   done_latency             unbounded    ``line_done_o`` exactly 4 cycles after the last word, and never
                                         otherwise, so every line gets exactly one, in order
   record_frame             bounded      the last-beat flag is set on the last beat of a record only, which
                                         is beat 2 of a drop record, beat 3 + ceil(18 W / 64) of a line
                                         record with W payload words and beat 3 + ceil(B / 8) of a B-mode
                                         line record with B bytes
   record_header            bounded      header type is line or drop, the mode bits 5:4 match the line,
                                         and the word count is W or 0, with W = 2C + M - 1 on a
                                         compound line, and B = C or C + 2 (M - 1) bytes on a B-mode
                                         line
   record_sta               bounded      header beat 0 bit 6 is the STA flag of the line, and header beat
                                         1 bits 31:24 hold the transmit mask on an STA line and the sign
                                         of the position on a line that is neither STA nor compound
   record_compound          bounded      header beat 0 bit 7 is the compound flag of the line, and header
                                         beat 1 bits 31:24 hold M on a compound line, in line and drop
                                         records
   record_bmode             bounded      header beat 0 bit 13 is the B-mode flag of the line, in line and
                                         drop records
   record_trailer           bounded      the trailer of a line record carries the coded, paired and
                                         inverted masks of the line's metadata in bits 27:16, bits 31:28
                                         are zero, and bit 10 is ``pri_late_i`` at the last word
   one_record               bounded      one record per line, written while the line is open
   record_at_done           bounded      at ``line_done_o`` the record is complete in the FIFO, and
                                         ``line_dropped_o`` matches its type
   fifo_room                bounded      the packer never writes more beats than the FIFO can hold
   space_accounting         bounded      level, promised beats and free space add up to 2,048
   write_within_promise     bounded      every written beat was reserved at admission
   record_complete_at_done  bounded      no reserved beat is left unwritten at ``line_done_o``
   ======================== ============ =================================================================

A drop never truncates an admitted record, because an admitted record is
framed to its full length and the FIFO has room for it. The harness gives
any number of later fire strobes in a line, so lines of paired zones, with up
to eight firings, are inside the proof, and a cover shows a record of a line
whose four zones are all paired. Every later strobe has a free invert flag, so
inverted pairs, alone or mixed with coded pairs, are inside the proof too, and
a cover shows the record of a line whose four zones are all inverted. Later
strobes also have a free member-first flag and open no line, so the member
strobes of a Doppler ensemble are inside the proof. A cover shows the record
of a Doppler line with two member strobes before its payload and the PRI-late
bit set. Two covers show the record of an STA line that fires every ring of
the build and that of a line with the sparse mask of rings 2 and 4. The
record of the sparse line is complete in step 11 of the large build and step
15 of the small build, and that of a line that fires every ring in steps 17
and 18. The bounded depth of 14 cycles of the large build therefore does not
reach the end of a line that fires all eight rings, while the depth of 18
cycles of the small build reaches the end of a line that fires all five.

Two covers show the record of a compound line: one of two looks with a second
look strobe and the PRI-late bit set (``compound_line_c``), and one of three
looks, whose two phase words come in one cycle (``compound_odd_c``). Both
records are complete in step 15 of either build, the shortest compound record
being 17 words (C = 8, M = 2). The bounded depth of 14 cycles of the large
build therefore reaches the header beats, the word count and M of a compound
record but not its end, while the depth of 18 cycles of the small build
reaches the end of both.

B-mode lines fall under the same properties. ``record_bmode`` checks bit 13,
``record_header`` the byte count and ``record_frame`` the beat count, and
``one_record`` and ``record_at_done`` give one record per B-mode line. Three
covers show the record of a plain B-mode line (``bmode_line_c``), of a
compound B-mode line of two looks (``bmode_compound_c``) and of an STA B-mode
line (``bmode_sta_c``). They are reached between steps 10 and 15, and the
deepest cover is still ``sta_line_c``.

The bounded depth reaches no drop record, because a drop needs a full FIFO.
The STA fields of drop records are therefore checked by ``record_sta_a`` in
the packer testbench, which drops STA lines behind a stopped stream, and the
compound fields by ``record_compound_a``, which sees a compound line dropped
the same way. Bit 13 of a B-mode drop record is checked by ``record_bmode_a``
in the same testbench, which drops B-mode lines behind a stopped stream.

4. Scan sequencer
=================

The harness drives free encoder steps (the encoder outputs are cut), free
scan-table data and free ``credit_i``. The active set, the Doppler settings
included, is free at reset, with a non-zero zone mask, and takes the committed
set at the edge that ends the cycle of ``commit_apply_o``, as the register
file does. The committed set on the commit port is free, has a non-zero zone
mask and holds still while ``commit_ready_i`` is high (assumption
``commit_frozen``). ``commit_ready_i`` stays high until the apply and falls
right after it (assumptions ``ready_held`` and ``ready_dropped``).
``commit_done_i`` follows ``commit_apply_o`` by one cycle, and
``commit_scan_i`` follows the offered ``commit_swap_i``. ``firing_done_i`` is
given only while a firing is active, and ``line_done_i`` only after the last
firing of the last member is done. The properties are listed below, with
F\ :sub:`0` the line-first strobe and R\ :sub:`m` the cycle in which member m
could start by the dead-time rule.

.. table:: Sequencer properties

   ======================== ==================================================================
   Property                 Statement
   ======================== ==================================================================
   first_fire_idle          no line-first strobe while a line is open
   fire_per_done            no fire strobe while a firing is active, so at most one fire per
                            ``firing_done_i``
   later_fire_in_line       a later strobe only inside a line and before the last firing of
                            its last member
   in_flight_flag           ``line_in_flight_o`` is high from the cycle after the line-first
                            strobe through the cycle of ``line_done_i``
   apply_idle               ``commit_apply_o`` never while a line is open or in the cycle of a
                            line-first strobe
   apply_ready              ``commit_apply_o`` only while ``commit_ready_i`` is high
   apply_once               ``commit_apply_o`` is one cycle long
   fire_idle                the walk fires only when its own line state is idle
   done_ends_line           ``line_done_i`` meets no active or remaining firing
   first_shot_a             the first firing of a member is a shot A
   shot_b_pairs             a shot B is never the first firing of a member and follows the
                            shot A of its zone
   shots_per_member         a member has at most eight firings
   shot_b_second            a shot B belongs to a zone of the second-shot set, (CODED and PAIR)
                            or INVERT
   shot_a_owes              a shot A of a zone of the second-shot set is never the last firing
   shot_b_next              the strobe after such a shot A is shot B of the same zone
   invert_shot_b            the invert flag is set only on shot B of an INVERT zone, never on a
                            coded firing
   shot_b_invert            every shot B of an INVERT zone carries the invert flag, and no other
                            shot B does
   member_first             a member-first strobe is the line-first strobe exactly when its
                            member index is 0
   member_line_first        the line-first strobe is a member-first strobe
   member_order             a later member-first strobe comes after the firing done of the
                            previous member's last firing, with the next member index
   member_constant          the member index and the last-member flag hold over the firings of
                            a member
   member_last              the last-member flag is set on member M - 1 of a Doppler line and
                            on look M - 1 of a compound line, and on member 0 of any other line
   member_not_early         member m starts no earlier than F\ :sub:`0` + m PRI
   member_after_ready       member m starts no earlier than R\ :sub:`m`
   member_not_held          member m starts in the first cycle that is at or after both, so it
                            starts at max(F\ :sub:`0` + m PRI, R\ :sub:`m`)
   member_late              ``ev_pri_late_o`` is high exactly in the strobe of a member that
                            starts after F\ :sub:`0` + m PRI
   member_late_level        ``pri_late_o`` is low in the cycle of the line-first strobe, and
                            after it holds the OR of ``ev_pri_late_o`` since that strobe
   sta_order                every strobe of an STA line has the STA flag and fires the lowest
                            ring of the build's transmit mask not yet fired, in ``tx_ring``,
                            and it is the last firing exactly when no ring is left
   sta_plain                every strobe of a line without the STA flag has sta, tx_ring and
                            sta_shift at 0
   sta_meta                 at the line-first strobe the metadata carries the line's STA flag
                            and the transmit mask of the build's rings, 0 without the flag
   compound_meta            at the line-first strobe the metadata carries the line's compound
                            flag and, on a compound line, M
   progress_shot_b          once shot A of a pair has had its firing done, shot B starts
                            within D + 1 cycles
   progress_ring            once a firing of an STA line that is not its last has had its
                            firing done, the next ring of the mask starts within D + 1 cycles
   progress_zone            once the last firing of a zone that does not end its member has
                            had its firing done, the next zone starts within D + 1 cycles
   progress_member          once the last firing of a member before the last has had its
                            firing done, the next member or look starts within
                            max(T - 1, D + 1) cycles
   reload_count_current     every end-entry read of the scan walk that is kept was addressed
                            from the scan count in use
   ======================== ==================================================================

The active set has no fired zone with both CODED and INVERT, a Doppler line
has 2 to 16 members, an STA line has exactly one zone, whose CODED, PAIR
and INVERT are clear, at least one ring of the build in its transmit mask and
no Doppler flag, and a compound line has 2 to 16 looks and neither the Doppler
nor the STA flag, because the commit check refuses other sets (assumptions
``code_legal_m``, ``doppler_legal_m``, ``sta_legal_m`` and
``compound_legal_m``, checked as assertions in the sequencer's unit
testbench). A compound line runs its looks as the members of a Doppler line,
so ``member_first``, ``member_order`` and ``member_last`` show that its looks
are 0 to M - 1 in order, with the last-look flag on look M - 1 alone. Together with
``later_fire_in_line``, ``sta_order`` shows that an STA line fires each ring
of its mask once, in ascending order, and nothing else. A cover reaches the
last firing of an STA line that fires three rings and ends on the top ring of
the build (``sta_third_ring_c``, step 15 of the large build), and another the
first strobe of look 2, the last look, of a compound line of three looks
(``compound_last_look_c``, step 15 of the large build). The proof holds for
every PRI up to 2\ :sup:`20` - 1, and the cycle count of a line saturates at
2\ :sup:`24` - 1, above every due time.

The progress properties bound each step of a line, with D the
``LINE_DEAD_TIME`` and T the ``DOPPLER_PRI`` of the active set. A harness
counter starts at 1 in the cycle after a firing done and counts until the
next strobe, and each property states that the count never passes its
bound while a strobe is owed. D + 1 is the next-firing count of the
Alaotra-BF Interface Specification, section 9. The member bound follows
from the member times of section 4.17 there. Member m starts at
max(F\ :sub:`0` + m T, R\ :sub:`m`), and member m - 1 started no earlier than
F\ :sub:`0` + (m - 1) T and before its last firing done, so
F\ :sub:`0` + m T lies at most T - 1 cycles after that firing done. Two covers
reach both bounds with a strobe in the last allowed cycle, shot B with D > 0
(``shot_b_on_bound_c``) and a member held for its due time
(``member_on_bound_c``), each in step 14 of the large build.

The progress properties count from the firing done, so they hold whatever
time a firing takes and need no assumption beyond the datapath contract
above (``firing_done_m`` and ``line_done_m``). The active set holds still over
a line, because no commit is applied while a line is open (``apply_idle``). A
firing done that never came would leave the line in flight. The datapath gives it at the last output word of
each firing, and line done after the last one, at the counts of section 9 of
the specification. With those counts the progress bounds also bound the time
that every line is in flight.

The end-entry reads are addressed from the scan count of the cycle before,
which differs from the count in use only in the cycle that applies a new
count, and a read of that cycle is dropped because the table changed. The
harness states ``reload_count_current`` on the walk's own signals with that
exemption. With the exemption removed the property fails in step 3, so it is
not vacuous.

The member properties relate counts of up to 24 bits, which PDR did not
close. They are proved by k-induction at depth 4 in the tasks
``members_large`` and ``members_small``, which turn every other property into
an assumption. Lemmas in the harness (``member_*_l``) tie the sequencer's line
count, due time, dead-time count and member state to the property module and
close the induction, and ``member_rings_l`` keeps the rings left of an STA
line apart from the zones and shots left.

The progress properties are proved the same way in the tasks
``progress_large`` and ``progress_small``, which turn the member properties
and every other property into assumptions. Their lemmas
(``progress_*_l``) tie the wait count to the dead-time count, to the waiting
state of the sequencer and to the due time of the next member. The PDR tasks
prove their properties without the member and progress properties, and the
member tasks without the progress properties, so the split is not circular.

5. Register file commit
=======================

The harness is an APB master that starts transfers at free times to
``LINE_ZONE_MASK``, ``LINE_SAMPLES``, ``LINE_MODE``, ``BMODE``, ``CMD``,
``STATUS`` and any of the 64 words from the base of the gain table, which hold
entries 0 to 32 and 31 unmapped words. Data, direction and strobes are free,
and a transfer is held until ``pready_o``. ``commit_apply_i`` is free but, as
the scan proof shows for the sequencer, it is given only while
``commit_ready_o`` is high, for one cycle and with no line in flight. The
sequencer scan port and the event inputs are idle.

The properties are listed below. Each of the first four is stated three times:
on the zone mask, on the B-mode flag of ``LINE_MODE`` (prefix ``flag_``) and on
the B-mode set (prefix ``bmode_``), which is ``BMODE`` together with all 33
entries of the gain table. A tracked write is a write to ``LINE_ZONE_MASK``,
``LINE_MODE``, ``BMODE`` or a gain entry.

.. table:: Commit properties

   ======================== ==================================================================
   Property                 Statement
   ======================== ==================================================================
   active_after_apply       the active value changes only in the cycle after ``commit_apply_i``
   applied_as_committed     in that cycle the active value equals the shadow value
   shadow_frozen            the shadow value never changes while a commit is armed
   locked_no_effect         a tracked write whose first access cycle sees an armed commit
                            leaves the shadow value unchanged
   locked_error             that write ends with PSLVERR
   locked_flag              that write sets ``ERROR.LOCKED``
   ======================== ==================================================================

The gain table is compared whole in the proof as in simulation, and no entry is
picked. PDR takes 72 s of the large task and 77 s of the small one, no longer
than with one freely picked entry. Covers show a locked write to the zone mask,
``LINE_MODE``, ``BMODE`` and gain entry 32, each ending in step 10.

6. Abstractions
===============

The proofs use the abstractions below. Each admits every behaviour of the real
design and more, so a pass carries over to the design.

.. table:: Abstractions

   ======================== ====================================================================
   Abstraction              Use
   ======================== ====================================================================
   one-address RAM          ``dv/formal/common/alb_ram_2p.sv`` and ``alb_ram_1p.sv`` replace
                            the wrappers in the fifo, packer and commit proofs. Each stores the
                            word of one free address and reads free data at every other
                            address. The fifo harness points it at the tracked beat.
   payload cut              the packer proof replaces the packed payload beats with free data,
                            the bytes of B-mode lines included. Beat counts and header beats
                            are kept.
   encoder cut              the scan proof replaces the encoder step, count and direction
                            outputs with free values.
   ======================== ====================================================================

7. Simulation pairing
=====================

Every property of sections 2 to 5 exists as an ``ALB_ASSERT`` of the same name
with the suffix ``_a`` (``_f`` in the proof), in the property module, or in the
RTL for the internal invariants (``alb_out_fifo``, ``alb_line_packer``,
``alb_scan_seq``, ``alb_scan_walk``, ``alb_ram_2p``). The property modules are bound into the
unit testbenches listed below. The environment rules that the property
modules assume in a proof (suffix ``_m``) are checked there as assertions on
the testbench.

.. table:: Bound testbenches

   ======== ============================ ===================
   Proof    Bind file                    Testbench
   ======== ============================ ===================
   fifo     tb_fifo_bind.sv              tb_packer
   packer   tb_packer_bind.sv            tb_packer
   scan     tb_scan_bind.sv              tb_scan
   commit   tb_commit_bind.sv            tb_regfile
   ======== ============================ ===================

8. Running
==========

``dv/formal/formal.mk`` defines ``formal``, which runs every task of every
``.sby`` file on at most two cores and fails if any task fails or is left
undecided, and ``formal-sim``, which runs the bound testbenches in the
simulator for both builds. It is included at the end of the top Makefile,
after the tool settings. Results go to ``build/formal``. On release 1.4
``make formal`` ran the 11 proof tasks and the 5 cover tasks of section 1 in
47 minutes, and every task passed. On release 1.5 the packer and scan proofs
(``make formal FORMAL_PROOFS="packer scan"``) ran their 8 proof tasks and 3
cover tasks in 6 minutes, and every task passed, as did ``make formal-sim``
for both proofs in both builds. On the merged RTL of release 1.5
``make formal`` ran all 16 tasks in about 10 minutes on a shared machine,
and every task passed, as did ``make formal-sim`` for every proof in both
builds. The packer proof was run again on its own
(``make formal FORMAL_PROOFS=packer``) after its ``done`` tasks were made to
keep their assertions.

On release 1.6 ``make formal`` ran the fifo and packer proofs, whose times are
those of section 1, and ``make formal FORMAL_PROOFS="scan commit"`` ran the 8
tasks of the scan and commit proofs. Every task passed. After the commit proof
was extended to the B-mode set, ``make formal FORMAL_PROOFS=commit`` ran its 3
tasks in 4 minutes 5 s on a shared machine, and every task passed, as did
``make formal-sim FORMAL_PROOFS=commit`` in both builds.

With the progress tasks, ``make formal FORMAL_PROOFS=scan`` ran the 6 proof
tasks and the cover task of the scan proof in 250 s and, in a second run,
229 s, and every task passed. The two progress tasks took 23 s and 21 s of
that. Without them the 4 proof tasks and the cover task took 220 s on the
same machine. ``make formal-sim FORMAL_PROOFS=scan`` passed in both builds,
with the progress assertions bound.

The packer ``done`` tasks and the scan ``prove`` and ``progress`` tasks
remove some assertions before the proof. Each of them then counts the
assertions it keeps by name (``done_in_line`` and ``done_latency``, the three
STA properties of the sequencer, and the four progress properties with their
four lemmas), so a selection that drops one of them fails the task instead of
proving less.

Faults were planted in copies of the RTL outside the repository to check that
the STA, progress and packer done properties and the commit properties can
fail. The STA faults of the scan proof were run as a bounded check of 24
cycles on the assertions of the ``prove`` tasks, the progress faults as a
bounded check of 24 cycles on every assertion of the harness, and the packer
faults in the packer tasks named in the table below. In the simulator the
first scan fault also fails ``sta_order_a`` and the header fault fails
``record_sta_a`` in ``make formal-sim``. A header whose bit 13 is wrong fails
``record_bmode_a`` in ``make formal-sim``. Each of the four progress faults
fails its own ``progress_*_a`` assertion in the scan testbench of the large
build.

The commit faults were run as a bounded check of 20 cycles on the assertions of
the large build, or in the ``prove`` task where the fault needs an apply. Each
also fails in ``make formal-sim``. The two decode faults fail
``locked_error_a``, ``bmode_shadow_frozen_a`` and ``bmode_locked_no_effect_a``,
the third fault fails ``bmode_active_after_apply_a`` and the fourth
``flag_applied_as_committed_a``.

.. table:: Planted faults

   ============================================== ===================== =================================================
   Fault                                          Task                  Result
   ============================================== ===================== =================================================
   later STA ring is the previous ring plus one   scan, SMALL           ``sta_order`` fails in step 13
   transmit mask not trimmed to the build's rings scan, SMALL           ``sta_meta`` and ``sta_order`` fail in step 11
   the same fault                                 scan, LARGE           no failure, because the build has all eight rings
   last STA ring never flagged as the last firing scan, SMALL           ``sta_order`` fails in step 13
   STA shift kept on a line without the STA flag  scan, LARGE           ``sta_plain`` fails in step 11
   shot B never started when D is 0               scan, both builds     ``progress_shot_b`` fails in step 14
   next ring of an STA line never started         scan, both builds     ``progress_ring`` fails in step 14
   next zone of a member never started            scan, both builds     ``progress_zone`` fails in step 14
   member held for its due time never started     scan, both builds     ``member_ready_l`` fails in step 14, and
                                                                        ``progress_member`` checked alone in step 16
   header STA bit held at 0                       packer records, SMALL ``record_sta`` fails in step 4
   every word of an STA line opens a record       packer records, SMALL ``record_frame`` fails in step 7
   no ``line_done_o`` for an STA line             packer done, SMALL    ``done_latency`` fails in the induction step
   gain entries decoded as not shadowed           commit BMC, LARGE     ``locked_error`` fails in step 9
   ``BMODE`` decoded as not shadowed              commit BMC, LARGE     ``locked_error`` fails in step 9
   active B-mode set loaded at every write        commit BMC, LARGE     ``bmode_active_after_apply`` fails in step 10
   applied B-mode flag taken from COMPOUND        commit, LARGE         undecided after 15 minutes, because an apply
                                                                        follows the check by hundreds of cycles
   ============================================== ===================== =================================================

9. Not covered
==============

The commit proof covers the zone mask and the B-mode set (the B-mode flag of
``LINE_MODE``, ``BMODE`` and the gain table). The other shadow registers and
tables rest on the regfile testbench. No commit is applied within a bounded
cover because the check takes hundreds of cycles, so the apply path rests on
the unbounded proof and on the regfile testbench. The packer record
properties are bounded, with N limited to 64, so a drop record (which needs a
full FIFO) is not reached in the proof and is covered only in simulation. The
trailer masks and the PRI-late bit are checked by ``record_trailer``. The
payload and the trailer's overrange, delay-range and saturation bits are
checked by the unit testbench, not by a proof.

The scan proof bounds the steps of a line from each firing done. The time
from the start of a firing to its firing done, and from the last firing done
to line done, is set by the datapath and checked by the top-level tests in
simulation (``doppler_pri`` against the member duration, and the
``linedone_*`` tests against the line-done counts). The packer proof covers
the last 4 cycles of it (``done_latency``).

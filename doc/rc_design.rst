Akebia-RC design
================

Akebia-RC is two pipelines that meet only in the stream tables. The issue side
takes slice requests in order, plans each picture in the context engine,
splits slices into basic units and gives every macroblock its QP. The feedback
side takes the encoder's statistics records in order, pairs them with the
slices in flight and turns each finished picture into a completion job for the
engine. The engine is the one place where the two meet, and it runs
completions before plans, so a plan always sees a state that is a function of
how many records had come back.

.. code-block:: text

   req_axis --> akb_rc_req --job--> akb_rc_ctx (engine, config and model tables) --> rpt queue --> rpt_axis
      sqp_axis <--|   |  ^                ^                    ^
                  |   |  +----plan--------+                    | completion jobs
                  |   +--> in-flight queue ----------+         |
                  v                                  v         |
             slice queue --> akb_rc_bu --bu queue--> akb_rc_aq --> mbqp_axis
                               ^   (progress table)   | (AQ table)
                      snapshot |                      | issue sums queue
                               |                      v
   stat_axis ---------------> akb_rc_fb (picture sums table) ----+
   APB4 <--> akb_rc_regs (commands, errors, counters) --> config table port of akb_rc_ctx

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``akb_rc_regs``
     - APB4 registers, the command sequencer (COMMIT, INIT, ABANDON,
       FLUSH_ALL, READ with wait states), per-stream committed and INIT
       toggle flops, sticky errors, counters
   * - ``akb_rc_req``
     - Request intake and checks, per-stream open-picture and issued-picture
       flops, the two-picture wait, plan and constant-QP jobs, dispatch, the
       in-flight queue (``akb_rc_inflight``), the ``sqp_axis`` register,
       ABANDON and FLUSH_ALL
   * - ``akb_rc_ctx``
     - The configuration and model tables with their port arbiter, and the
       engine that runs plans and completions on one datapath: the job
       sequencer (``akb_rc_ctx_engine``), the plan and completion steps
       (``akb_rc_ctx_plan``, ``akb_rc_ctx_comp``), and the shared LOG2, EXP2,
       multiplier and divider (``akb_rc_ctx_math``)
   * - ``akb_rc_bu``
     - Basic-unit partition and decisions, the snapshot side
       (``akb_rc_bu_snap``), the per-stream progress table, slice responses
   * - ``akb_rc_aq``
     - Macroblock QPs from activity and ROI, the per-stream AQ table
       (previous picture mean, running picture sums), the issue sums of each
       picture
   * - ``akb_rc_fb``
     - Record intake and matching, the loss rule, slice and picture sums in
       the per-stream picture table, snapshots, completion jobs
   * - ``akb_rc_log2``, ``akb_rc_exp2``
     - The fixed-point LOG2 and EXP2 of the specification, combinational,
       registered by their users
   * - ``akb_rc_div``
     - The radix-4 sequential divider behind DIVR and DIVC, one in the
       engine's shared arithmetic and one in the basic-unit guard

``akb_rc`` holds the units, the queues between them and the reset
synchronizer.

Queues between the units
------------------------

.. list-table::
   :header-rows: 1

   * - Queue
     - From, to
     - Depth
     - Record
   * - slice queue
     - ``akb_rc_req`` to ``akb_rc_bu``
     - 2
     - ``rc_slice_t``
   * - basic-unit queue
     - ``akb_rc_bu`` to ``akb_rc_aq``
     - 4
     - ``rc_bu_t``
   * - in-flight queue
     - ``akb_rc_req`` to ``akb_rc_fb``
     - ``SLICES_IN_FLIGHT``
     - ``rc_inflight_t``, with a head-aligned view of every entry
   * - issue sums queue
     - ``akb_rc_aq`` to ``akb_rc_fb``
     - ``SLICES_IN_FLIGHT``
     - ``rc_sums_t``, one per picture
   * - completion queue
     - ``akb_rc_fb`` to ``akb_rc_ctx``
     - 4
     - ``rc_comp_job_t``
   * - report queue
     - ``akb_rc_ctx`` to ``rpt_axis``
     - 2
     - ``rc_rpt_t``
   * - QP queue
     - ``akb_rc_aq`` to ``mbqp_axis``
     - 2
     - the QP beat and its ``tlast``

The plan job and its answer go between ``akb_rc_req`` and ``akb_rc_ctx``
directly, one at a time, and the snapshot request and answer between
``akb_rc_bu`` and ``akb_rc_fb``.

Stream tables
-------------

Every table is one ``akb_ram_sp`` of ``NUM_STREAMS`` words. The platform's
RAM macros have a single port, so each table has one writer and, where it has
two clients, an arbiter.

.. list-table::
   :header-rows: 1

   * - Table
     - Unit
     - Writer
     - Readers and arbitration
   * - configuration
     - ``akb_rc_ctx``
     - register commands (COMMIT)
     - the engine, once per job, and the register block (COMMIT and READ);
       a register request is granted in the first cycle the engine does not
       use the port, and the engine uses it one cycle per job
   * - model
     - ``akb_rc_ctx``
     - the engine
     - the engine only
   * - progress
     - ``akb_rc_bu``
     - basic-unit control
     - basic-unit control only
   * - AQ
     - ``akb_rc_aq``
     - the AQ unit
     - the AQ unit only
   * - picture sums
     - ``akb_rc_fb``
     - the feedback unit
     - the feedback unit, for its own slice retirements and for snapshots

The progress, AQ and picture-sum tables have one client each, so they sit in
the unit that owns them instead of behind the engine's arbiter. None of the
tables is reset. Each unit that keeps state across pictures in a table also
keeps per-stream flops that are reset: the engine compares a per-stream
acknowledge toggle with the INIT toggle of the register block (a difference
means the state is fresh), the AQ unit a valid flop per stored mean, and the
feedback unit a valid flop per picture-sum word. The register block sees the
engine's acknowledge and leaves a toggle alone while it is still waiting for
it, because a second toggle (a first COMMIT and then INIT before any plan)
would cancel the request. These per-stream flops are read as zero for a stream
number past the last stream, which can only happen when ``NUM_STREAMS`` is not
a power of two, so that no X leaves them. The model word holds the state of
the three picture types, the offsets of I and B to P, the CPB and VBR state
and the two in-flight slots in exactly 512 bits, two 256-bit macros, and the
engine refuses to elaborate if that part grows past it. A plan sees at most
one slot, and that slot is then the newest one, so only the newest picture
keeps the ``LOG2(Tbu)`` (14 bits) and ``pic_mbs`` (18 bits) that its
projection needs. They sit in a 32-bit table of their own (``u_newest_table``,
one 256x32 macro of about 344 um2, against 2,752 um2 for a third 256-bit
column).

Ordering rules and how they hold
--------------------------------

Two pictures of one stream can be live at once, so nothing per stream holds
the sums of "the current picture". A picture's issue sums are added up in the
AQ table between its slices and leave in the issue sums queue after its last
slice. Its feedback sums are kept in the picture-sum word tagged with the
picture's ``pic_seq``, and leave in its completion job. The engine never reads
either from a table.

The engine takes completion jobs before plans, and a plan starts only in a
cycle where the completion queue is empty, the feedback unit is settled (no
record half processed), no abandoned entry waits at the head of the in-flight
queue, and the feedback unit can read its picture-sum table in that same
cycle. In that cycle the feedback unit reads the sums word of the stream's
previous picture and catches the head slice's live sums, the position and
the stream's valid bit, and adds the two parts two cycles later, so the
snapshot of the picture in flight is ready at the plan's first step. The
position is sampled in the same cycle, so the snapshot, the position and the
model state describe the same record count by construction, and a plan is
never taken again. The plan has the lowest priority on the table port, after
retirements, head loads and basic-unit snapshots, so it never stalls
``stat_axis`` or a decision. The plan also reports the stream's completion
count, which a reference model uses to find the state.

The two-picture wait sits in the request unit, ahead of the engine, so it
can never hold a completion job. ABANDON and FLUSH_ALL are served even while
that wait holds a request, because they may be what releases it.

Basic-unit control
------------------

``akb_rc_bu`` holds one slice at a time and decides its units in order. Its
snapshot side (``akb_rc_bu_snap``) takes the feedback snapshots and works out
everything a decision needs that does not depend on the previous unit's QP:
``LOG2(rem)``, the projection base ``ls0``, the guard's ``lg0``, whether
there is room under ``Umb``, and the guard QP ``qb + DIVC(...)`` from its own
divider. It then searches the picture's clip range for the QPs at which the
decision changes, and a result with those QPs is *full*. A unit whose picture
has a full result is decided in the cycle the unit before it enters the
basic-unit queue, so decided units can enter the queue one a cycle, whatever
their size, in every mode.

The search rests on the decision being monotonic in ``qc``. The slope
``(alpha * d) >> 8`` only rises with ``qc``, EXP2 and LOG2 only rise with
their arguments, so ``proj`` and ``gproj`` only fall as ``qc`` rises. The
tolerance therefore steps up for every ``qc`` below some QP, steps down from
some QP on, and the guard acts below a third one. The two LOG2 compares
become compares of EXP2 alone: LOG2 is monotonic, so ``lp > LOG2(Tbu) + tol``
holds exactly when ``proj`` reaches the least value whose LOG2 is above the
bound, and that value less the snapshot's ``bits`` is a bound on EXP2. The
least value comes from the table in one cycle: the first entry that reaches
the bound's fraction gives the six bits below the leading one. The guard
compare is already one of EXP2 with ``Umb - bits``. Three bitwise searches
then count, from the low end of the clip range, the QPs at which each
compare holds, six rounds for a range of up to 63 QPs and seven for 64. A
probe takes three registered stages (``d``, the slope, both EXP2), so the
three searches share one pipeline, and each issues its next probe in the
cycle its last one is judged, with both possible candidates formed ahead.
The short decision is then ``qc`` compared with the three QPs, the guard QP
raised to at least ``qc + 1``, the step and the clip. It gives exactly what
the four steps would give from the same snapshot.

A result can be used before its search ends. It is *partial* from the step
after the logs and the guard rate, which is also when the search starts,
and a decision on a partial result runs the four registered steps: the
slope, both EXP2 projections, the guard compare, LOG2 of the projection, the
tolerance steps and the clip. The guard QP comes six cycles later from the
divider, and the last step waits for it only when the guard acts and then
decides in the cycle it comes. While the guard QP is due, a job is dropped
only when no decision of its picture is coming, and then its partial result
goes with it, because nothing would complete it. A partial result never
replaces a full one of its picture, so decisions keep the short path while a
newer snapshot is searched, and the full result replaces the older one when
its search ends. The search ends 22 cycles after it starts (25 with a range
of 64 QPs).

The snapshot side keeps two results, each tagged with its stream and
picture. A decision takes the newest result of its picture and marks it
taken. A taken result is worked out again from a new snapshot while more
decisions of its picture are to come, so decisions share snapshots when they
come close together. The reported position names the snapshot each one
used, which is all the model needs. A result is partial eight cycles after
its work starts: the request goes out in the next cycle, the answer comes
three cycles after it is taken, and the logs and the guard rate take three
more. The snapshot side picks its work in this order:

#. the picture being split, when one of its decisions waits or more are to
   come and it has no result
#. the picture of the slice at the head of the slice queue, when that is a
   first slice of a picture that will need a decision, or a later slice that
   follows a slice of another stream, and it has no full result
#. the picture being split again, when its result is partial, or was taken
   while more of its decisions are to come

Work that no decision waits for gives way. A job is dropped when its picture
is no longer wanted, or when its picture has a result while another wanted
picture lacks the one it needs. The feedback unit answers one snapshot at a
time, so a dropped job whose request it has taken still has its answer come
back, and the next request goes out after that answer is thrown away. A new
result goes to its picture's slot, else to a slot that holds neither the
picture being split nor the head slice's, and of two such to the one less
recently written or taken. The other one is then most often the picture of a
later slice still to come, as when two streams interleave and a slice of a
third comes between them.

A later slice of another stream names its picture itself, so its snapshot
work can start as soon as it reaches the head, before its progress word is
read. The work would then wait after the answer until the read has given it
the picture's constants, but the read always comes first. A later slice that
reaches the head as the slice before it ends, and whose picture lost its
result, waits for that work and the four steps after its take. One whose
picture kept a full result is decided as it is taken.

A first slice's picture has had no QP issued, so no record of it can have
come back. Its first result is worked out from the empty snapshot at the
plan's position, without a request to the feedback unit, and is partial four
cycles after its work starts, which is the cycle the slice reaches the head
when the snapshot side is free. A picture still in its first slice that has
no result when a decision comes due, because other work held the snapshot
side while the slice waited at the head, takes the same empty snapshot. When a first slice of a stream is taken,
results and work of that stream's older pictures are dropped, because the
two-bit picture number comes round again after four pictures.

The next slice is taken from the slice queue in the cycle the current
slice's last unit enters the basic-unit queue. What it needs before its
first unit can leave depends on its kind:

.. list-table::
   :header-rows: 1

   * - Next slice
     - Its progress
     - Its first unit enters the queue
   * - error slice
     - none
     - in the cycle after the take
   * - first slice
     - the plan, loaded at the take, which also sizes the first unit
     - in the cycle after the take, without a decision
   * - later slice of the stream of the newest slice without error
     - the flops, as that slice's last unit updated them
     - in the cycle after the take when the picture has a full result,
       else after the four steps
   * - later slice of another stream
     - the progress table, read while the slice waits at the head
     - in the cycle after the take when the read has settled and the
       picture has a full result, else after the four steps

An ending slice without error writes its progress to the table in the cycle
of the take. A later slice of another stream therefore has its word read in
an earlier cycle, while it waits at the head, and is taken only after that
read. A slice that reaches the head while the unit is idle is read in that
cycle and taken in the next.

For example, take two pictures of 130 macroblocks of one stream in CBR, each
in two slices of 65, with units of 4. The first slice's last unit is
macroblock 64 alone. Once the picture's first search has ended, the units of
four are decided a cycle apart, faster than their beats, so the queue fills
while the beats drain it. The one-macroblock unit is decided in the cycle
the unit before it leaves, and the later slice's first unit, which shares
the picture and so its full result, in the cycle after that. Its first QP
beat follows the single beat of the last unit directly.

The unit keeps one slice QP response at a time for the request unit's
response queue. The next slice's first unit may go out in the cycle that
response leaves, so two slices of one unit each can also follow each other
in consecutive cycles.

Timing plan
-----------

The clock is 480 MHz (2.08 ns). LOG2 and EXP2 are a leading-one search, a
shift and a 64-entry table, each given a register stage on both sides by its
user. The engine has one pipelined multiplier and a radix-4 sequential
divider for ``DIVR`` and the mean QP, whose quotients are short. A
basic-unit decision from a full result is a few 7-bit compares in one cycle,
and from a partial one a chain of four registered steps. The snapshot side
catches each snapshot in one cycle and takes the remaining macroblock count
from it a cycle later, because the snapshot's macroblock count reaches it
from the in-flight queue through the feedback unit. The in-flight queue is in
flops, and the feedback unit registers the match of a record against all
entries before it acts on it. The register block registers counter writes,
and a two-entry queue keeps ``mbqp_axis_tready_i`` out of the AQ unit's
stall.

The CPB guard runs beside the tolerance projection and adds no step to a
decision. A cycle after the snapshot is caught, the snapshot side registers
the room under ``Umb`` and the logs of the snapshot's bits and macroblock
count. The step that takes the log of the remaining count also picks the
guard's rate: the model's rate per macroblock, or the rate of the returned
records once a row of them is back. In the next step the DIVC numerator goes
into the guard's divider, whose quotient is ready six cycles later and goes
into the result. In the decision, the guard's projection uses a second EXP2
and a 40-bit sum in the same steps as the tolerance projection, and the last
step picks the guard QP, raises it to at least ``qc + 1`` and clips it in one
cycle. A decision catches its picture's result a step before EXP2 uses it,
from the slot or as the snapshot side writes it, so that no slot lookup sits
ahead of EXP2. Guard starts are counted down like ``bu_size`` boundaries, by a
second counter in the progress word. Decisions can run ahead of the QP beats
only as far as the basic-unit queue (four entries) and the AQ unit's stages
allow, so a guard decision works from a snapshot at most a few guard
intervals older than its first macroblock.

Only the valid bits of the AQ pipeline's four stages are reset. Every use of
a stage's fields is qualified by its valid bit, so the stage registers can
start from any value and need no reset.

Budgets (measured figures are in the README):

.. list-table::
   :header-rows: 1

   * - Path
     - Budget
   * - plan, from job to answer, engine idle
     - 40 cycles (40 by the engine's schedule, 36 steps)
   * - completion job
     - 40 cycles (28)
   * - basic-unit decision, snapshot side included
     - 16 cycles (4 at most at the port in ``rc/target_latency``)
   * - slice QP after its request beat
     - 128 cycles (48 in ``rc/target_latency``)

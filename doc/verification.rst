Verification
============

Every unit has its own cocotb testbench, and the whole block has top-level
tests. Both run on the team simulator with every bound checker compiled in,
so a failed concurrent assertion fails the test that was running. Lint and a
synthesis read of the design guard the RTL before any simulation. The tools
behind each step and their versions are listed in the tools README.

File lists
----------

Every list holds one path a line, relative to the repository root, and may
pull in other lists with ``-f``. Comments start with ``//``.

.. list-table::
   :header-rows: 1

   * - list
     - contents
   * - ``rtl/lib/lib.f``
     - RAM wrappers, reset synchronizer and other shared modules
   * - ``rtl/<unit>/<unit>.f``
     - the synthesizable files of one unit, without ``lib.f`` and without
       checkers
   * - ``rtl/<unit>/<unit>_chk.f``
     - the bound checkers (``*_chk.sv``) of that unit; it must exist, empty
       if the unit has none
   * - ``rtl/lib/lib_chk.f``
     - the checkers of shared modules, if there are any
   * - ``rtl/cvy_top.f``
     - the include directory, ``lib.f``, every unit list and the top; this
       is the synthesis list
   * - ``dv/checkers.f``
     - ``lib_chk.f`` and every unit checker list
   * - ``dv/unit/<name>/sources.f``
     - extra files for one testbench (models, packages); for a testbench
       of part of a unit, every RTL file and checker it needs

The include directory ``rtl/include`` is given once, by the tool command or
by ``rtl/cvy_top.f``, and never inside a unit list.

Make targets
------------

.. list-table::
   :header-rows: 1

   * - target
     - what runs
     - output
   * - ``make unit UNIT=<unit>``
     - ``dv/unit/<unit>/test_<unit>.py`` on the simulator, with ``lib.f``,
       the unit list, its checker list, ``sources.f`` and the harness
     - ``build/unit/<unit>/``
   * - ``make unit-verilator UNIT=<unit>``
     - the same testbench on Verilator, with line and branch coverage
     - ``build/unit-verilator/<unit>/``
   * - ``make top``
     - every ``dv/top/test_*.py``, one simulator run each
     - ``build/top/<module>/``
   * - ``make test``
     - every unit testbench and every top-level test, in parallel
     - the runs above
   * - ``make lint``
     - Verilator ``-Wall --lint-only`` and slang on the top list and on
       every unit list, each with its checkers
     - none
   * - ``make elab``
     - synthesis reads ``rtl/cvy_top.f`` and refuses latches, logic loops,
       undriven and multiply driven nets
     - ``build/elab/``
   * - ``make ci``
     - ``lint``, ``elab``, ``test`` and ``mutants``
     -
   * - ``make mutants``
     - the mutation table rows of the units in ``MUTANT_UNITS``
     - ``build/mutants/<id>/``
   * - ``make mutant-proofs``
     - the equivalence proofs of the rows marked ``proved``
     - ``build/mutants/<id>-eqy/``
   * - ``make model``
     - the protocol models (not part of ``ci``)
     - ``build/model/``
   * - ``make gls``
     - the netlist of ``make synth`` (or ``GLS_NETLIST``) with the cell
       models, from unknown values: ``dv/gls/test_reset_x.py`` and
       ``test_routing.test_ethertype_not_tunnel`` (not part of ``ci``)
     - ``build/gls/<run>/``
   * - ``make equiv [UNIT=<unit>]``
     - equivalence of each unit's synthesized netlist, or of
       ``EQ_NETLIST``, with its RTL (not part of ``ci``)
     - ``build/equiv/<unit>/``
   * - ``make venv``
     - creates or completes ``.venv`` with the pinned Python packages
     -

Every folder ``dv/unit/<name>`` holds one testbench, ``test_<name>.py``,
and runs with ``make unit UNIT=<name>``. Its toplevel is
``dv/unit/<name>/tb_<name>.sv`` when that file exists, otherwise
``cvy_<name>``. The files compiled depend on the folder:

.. list-table::
   :header-rows: 1

   * - folder
     - files
   * - an RTL unit (``sta``)
     - ``lib.f``, the unit list, its checker list, ``sources.f`` and the
       harness if present
   * - part of a unit, with ``sources.f`` or a harness (``egr_can``)
     - ``lib.f``, ``sources.f`` and the harness
   * - anything else (``regs``)
     - none: the folder runs under pytest

Every RTL unit must have a testbench of its own. A unit that is covered by
the testbenches of its parts is taken off ``UNIT_TESTBENCHES`` in the
Makefile. A top-level test uses ``dv/top/tb_top.sv`` as toplevel when it
exists, otherwise ``cvy_top``.

Every run takes its seed from ``SEED`` (default 1), which sets
``COCOTB_RANDOM_SEED`` and the simulator seed. ``RUN_TIMEOUT`` (default
1,800 s) bounds one simulator run in wall-clock time.

Registers and memories normally start unknown. With ``RANDOM_INIT=1`` every
register and memory of the design under test starts from a value drawn from
the seed instead, and a top-level test module named ``test_*_random_init``
always runs that way. Such a test must pass from any start state, through
reset and initialization.

Judging a run
-------------

A run passes only if its ``results.xml`` exists, holds at least one test,
and every test in it passed. A simulator error printed while a test runs (a
failed assertion, ``$error`` or ``$fatal``) fails that test even where
cocotb reported it as passed. An error before the first test, a missing
results file, a non-zero simulator exit that no test accounts for and a
wall-clock time-out each count as one failure. A missing testbench or file
list is never skipped: the run fails and names the file. A run stops at its
1,000th simulator error (``SIM_ERROR_LIMIT``), and the tests it did not
finish fail with it.

``make test`` closes with one line that sums every run, in the form
``12 passed, 0 failed``, and fails if any test failed.

A test listed in ``dv/known_failures.txt`` fails for a known reason. Each
line gives the run folder, the test, the check in double quotes and the
reason. The check is a regular expression. The test still counts as failed
in the closing line, but it does not fail the target while every failure it
shows matches the check, that is the failure message in ``results.xml`` and
every simulator error line charged to it. Any other failure fails the
target. A test that gathers several checks into one message therefore
raises the listed check on its own, with a message that starts with its
name, and only after every other check has passed.

Mutation runs
-------------

The mutants are deliberate test bugs: each is applied to a copy of the
tree, never to the product. ``dv/mutants/mutants.tsv`` lists one-line
faults, one a row:

.. list-table::
   :header-rows: 1

   * - column
     - contents
   * - ``id``
     - ``M001`` and up
   * - ``unit``, ``file``, ``line``
     - where the fault goes
   * - ``old``, ``new``
     - the line without its indentation, before and after
   * - ``test``
     - the run that should catch it, ``unit:<name>`` or ``top:<module>``,
       optionally narrowed to one cocotb test as ``unit:<name>:<test>``
   * - ``status``
     - ``new``, ``killed``, ``proved``, ``survived``, ``build-error``,
       ``timeout``, ``not-proved``, ``gone`` or ``equivalent``
   * - ``reason``
     - why a row is ``gone``, ``proved`` or waived as ``equivalent``,
       otherwise empty

``scripts/mutants.py draw --units "sta rel" --count N --seed S`` adds rows.
It takes the lines of the unit lists that an operator applies to, skips
declarations and the reset condition (``if (!rst_n)``), and draws with
``shuf`` from a byte stream made from the seed. The operators are: ``==``
and ``!=`` swapped, ``&&`` and ``||`` swapped, ``&`` and ``|`` swapped,
``+ 1`` and ``- 1`` swapped, ``<`` to ``<=``, ``>`` to ``>=``, the low bit
of a sized constant flipped, and an ``if`` condition negated. Half the rows
come from control lines: ``if`` and ``case`` lines and assignments to a
signal named like a control (``_valid``, ``_ready``, ``_en``, ``_we``,
``_sel``, ``_state``, ``_next``, ``_stall``, ``_last``, ``_hit``,
``_done``, ``_full``, ``_empty``, ``_pop``, ``_push``, ``_grant``,
``_req``, ``_ack``, ``_busy`` and a few more, with an optional stage
suffix). The operator of each row is drawn the same way.

The table holds 49 rows. The first draw gave M001 to M030 across the units.
Reworks removed the lines of M013, M017, M018, M019 and M020 before their
first run, so these rows never ran and are ``gone``. M040 was killed, and
its line was removed later. The first runs looked a row up only at its
recorded line and marked M001, M003, M004, M005, M007, M008 and M023
``gone``, although their text had only moved. M002, M015, M016 and M028
were then marked ``gone`` after reworks near their lines, M002 after it had
survived, although their text was still in the design. M031 to M046 were
drawn by the script to replace the sixteen rows then ``gone``. Once rows
were looked up by their text, the eleven came back with their original
faults, and each is now killed or proved. M047, M048 and M049 were added by
hand for the release unit's new queue and were not drawn, and the faults of
M047 (``<=`` made ``<``) and M049 (a term of a compare removed) are not on
the operator list. Two faults were rewritten onto the line that now does
the same job, with the same operator: M042 when the release unit's hold
push came to test ``release_turn`` instead of ``release_now``, and M046
when the MAC unit's lane state moved to one write enable per lane
(``lane_cell0[i]`` instead of ``lane_cell0[req_lane]``). Every other row
keeps its fault as drawn, and no row was drawn again.

``make mutants`` takes the rows of the units in ``MUTANT_UNITS``, and
``scripts/mutants.py run --ids "M002 M015"`` takes single rows. Each run
first looks up every row it takes by its old text, rows marked ``gone``
included, and moves the ``line`` column to where the text now stands. Where
the text occurs more than once in its file, the row takes the occurrence
nearest its recorded line, and the earlier of two at the same distance. A
row whose text is in no line of its file, or whose file is gone, is marked
``gone`` with the reason and is not run. A ``gone`` row whose text appears
again becomes ``new`` and takes its status from its next run.
``scripts/mutants.py check`` does the same lookup for every row of the
table without running any.
Every other row is run on the simulator. The Makefile, ``tools``,
``scripts``, ``rtl`` and ``dv`` are copied to ``build/mutants/<id>/``, the
row is applied to the copy, and the named test runs there. The product tree
is never changed. Before the rows, each named test runs on an unchanged
copy in ``build/mutants/baseline-<test>/``, and the target stops if one
fails. Ten times the length of that run, and at least 300 s, is the
wall-clock limit of every row that names the test.

A failed test kills the row, whether it was stopped by an assertion, a
checker, a model comparison or the testbench's own cycle watchdog. A build
error, a run that ends without a verdict and a wall-clock time-out do not.
A test listed in ``dv/known_failures.txt`` counts as failed, in the
baseline and in a row's run, only if it fails on a check that its listing
does not name, as in ``make test``, so a unit testbench with a known
failure still serves as the test of its rows.
The results are written to the ``status`` column. The target fails if a
row survived, failed to build or timed out, and reports the rows that are
gone without failing on them.

A row names the one cocotb test that kills it, normally the shortest one,
so that a row costs seconds of simulation. cocotb seeds each test from its
name, so the named test draws the same stimulus alone as within the whole
testbench. A test can still fail only after an earlier test has failed and
left the unit in a bad state, so the test of a row is confirmed by a run of
the row with that test alone. A survivor gets a stronger test in its unit's
testbench.

A fault that no output can show, such as a reset value that is overwritten
before its valid bit is set, is marked ``proved`` once eqy has proved the
mutated copy equivalent to the product, with the reason in the table. The
proof of row ``<id>`` is configured in ``dv/mutants/<id>.eqy``, which reads
the product files under ``{gold}`` and those of a mutated copy under
``{gate}``. The registers that carry the fault, and the valid bits that
guard them, are left unmatched, so that each partition spans the relation
that hides the fault. The scope of a proof is the smallest module of the
design whose ports do not show the fault (``cvy_egr_eth`` for M045). Where
only the top would do, the module of the fault and the reader of its port
are instantiated in a module of their own in ``dv/mutants``
(``cvy_sta_cmt_log`` holds the commit stage and the drop log). Unchanged
submodules and the RAM wrappers are read as black boxes, unless the fault
reaches a RAM's write data. A proof passes only when every partition is
proved. An unknown partition or a run stopped by its time limit (1,800 s)
leaves the row unproved.

Induction over a few cycles proves a register that is reloaded in every
cycle. A register that holds its reset value until a later load needs the
reset state as the start of the proof. Its scripts give the registers their
reset values as start values, by a simulated reset (``sim -w``) or, where
black boxes rule out simulation, by ``setattr`` on the registers of the
fault. Where the reset is simulated, it is held for two cycles over a run
of one, because the simulator writes the state after its last clock edge,
and ``select -assert-count`` lines stop the script unless the registers of
the fault start from their reset values. A property-directed engine
(``abc pdr``) then proves the partitions that induction leaves open.

``make mutants`` proves every ``proved`` row of its units again, because a
change elsewhere in the module can break the equivalence without touching
the line, and fails if a proof does not pass. ``make mutant-proofs`` runs
the proofs of all ``proved`` rows. A row that no test kills and no proof
covers can be waived as ``equivalent`` with its reason, and at most two
rows of the table may be waived.

``make ci`` runs ``make mutants`` over every row of the table after the
tests, and the step ends with the count of each status and the number of
rows. ``MUTANT_UNITS`` narrows it to some units by hand. The step took the
following times per unit with ``JOBS=2`` on eight cores:

.. list-table::
   :header-rows: 1

   * - unit
     - rows run
     - proofs
     - time
   * - ingress
     - 6 killed
     - M002 (21 s), M034 (8 s)
     - 82 s
   * - buffer
     - 5 killed
     - M007 (8 s), M037 (2 s)
     - 19 s
   * - lookup
     - 3 killed
     - M011 (109 s)
     - 117 s
   * - order and state
     - 3 killed
     - M016 (7 s), M039 (27 s)
     - 173 s
   * - MAC
     - 4 killed
     -
     - 12 s
   * - egress
     - 4 killed
     - M045 (124 s)
     - 148 s
   * - registers
     - 3 killed
     -
     - 5 s
   * - release
     - 6 killed
     - M043 (77 s)
     - 479 s

Run one unit after the other, the eight units took 1,035 s, 383 s of it in
the proofs.

Protocol models
---------------

``make model`` checks the two models of the commit protocol described in
the commit protocol models document. It installs Rumur when it is missing.

Lint waivers
------------

Waivers are kept in ``dv/lint/verilator.vlt`` (Verilator configuration) and
``dv/lint/slang.f`` (slang options). Each waiver is preceded by a comment
that gives its reason, and is narrowed to the files or messages it concerns.

Coverage
--------

``make coverage`` measures line and branch coverage of the shipped RTL on
Verilator. It runs every unit testbench that has a cocotb toplevel (the
folders that run under pytest have none) and every top-level test, merges
their coverage files with ``verilator_coverage --write`` and reports the
result per unit and in total. The runs are the same testbenches as those of
``make test``, judged by the rules of the section above with Verilator's
``%Error`` and ``%Fatal`` lines as simulator errors.

.. list-table::
   :header-rows: 1

   * - tests
     - team simulator
     - Verilator
   * - model tests (``dv/model``)
     - ``make test``, under pytest
     - none
   * - unit testbenches with a cocotb toplevel
     - ``make unit``, ``make test``
     - ``make unit-verilator``, ``make coverage``
   * - unit folders that run under pytest (``ram``, ``regs``)
     - ``make test``
     - none
   * - top-level tests
     - ``make top``, ``make test``
     - ``make top-verilator``, ``make coverage``

.. list-table::
   :header-rows: 1

   * - run
     - toplevel
     - output
   * - every unit testbench, as ``make unit-verilator``
     - the harness or ``cvy_<unit>``
     - ``build/unit-verilator/<name>/``
   * - every ``dv/top/test_*.py``, also alone and with the same settings
       by ``make top-verilator``
     - ``tb_top``, built once for all tests
     - ``build/top-verilator/<module>/``
   * - merge and report
     -
     - ``build/coverage/``

Verilator has no unknown value, so every Verilator run starts each variable
from a value drawn from the seed (``VERILATOR_RESET_VALUES=2``), the
coverage runs included. The RAM wrappers have no reset, and at the first
clock edge their enables still hold those start values, because the unit's
asynchronous reset has not yet cleared the registers that drive them. Their
checkers are therefore armed from the second edge on.

Verilator stops a run at its first ``$error`` unless given a limit, which
would fail every later test of the run together with the one that set it
off. The runs are given a limit of 1,000 errors (``VERILATOR_ERROR_LIMIT``),
as on the simulator. A folder that runs under pytest has no toplevel, and
``make unit-verilator`` fails on it with that message.

Verilator's ``--coverage-line`` places two kinds of points:

.. list-table::
   :header-rows: 1

   * - kind
     - one point for
   * - line
     - the body of every ``always`` and ``initial`` block, function and
       task, every ``case`` item (``default`` included), and the arms of an
       ``if`` ... ``else if`` chain: each arm followed by ``else if``, and
       the last ``if`` and its ``else`` when the chain ends in an ``else``
   * - branch
     - each of the two outcomes of every other ``if``, where the outcome
       without an ``else`` is a point of its own, and each of the two
       outcomes of every ``?:``, in procedural code and in continuous
       assignments

Every arm of every ``if`` and every written ``case`` item is therefore a
point of one of the two kinds. A ``case`` without ``default`` has no point
for a value that matches no item, a continuous assignment without ``?:``
has none at all, and expression, toggle and state machine coverage are not
collected.

Only the files ``rtl/**/*.v`` are counted. Checkers, harnesses and models
are compiled into the runs but left out of the figures. A point is one place
in the source (file, line, column, kind and arm), and it is covered when any
instance of its module reached it in any run, whatever the instance's
parameters. The runs build the RAM wrappers without ``CVY_MACROS``, so their
macro branch carries no point. The RAM wrapper testbench compares it with
the array branch on the simulator.

``make coverage`` fails when any of these holds:

- a run failed or left no ``coverage.dat`` (a listed known failure is
  reported and counted, as in ``make test``, but does not fail the target),
- a file under ``rtl/`` was compiled in no run,
- line or branch coverage of the total is under 90 % (``COVERAGE_MIN``),
- an exclusion entry no longer matches its source line, names a line without
  a coverage point, or excludes a point that a run reached,
- a ``verilator coverage_off`` pragma in ``rtl/`` has no exclusion entry.

Figures per unit are printed for the designers and do not fail the target.
The output folder holds:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``merged.dat``
     - every run merged, in Verilator's coverage format
   * - ``uncovered.txt``
     - one line per uncovered point: ``path:lines``, the kind, and the
       source text of the line

The script also prints, for each unit, the three areas with the most
uncovered points, where an area is a stretch of one file whose uncovered
points lie at most four lines apart.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists the code that cannot be reached by
design, such as the ``default`` of a state machine whose register is only
ever loaded with named states. Code that is merely untested is never listed.
Each entry is one line::

   rtl/lkp/cvy_lkp.v:254 | default: begin | reason

The text in the middle must still be found on that source line, which
catches an entry left behind by an edit unless its new line happens to read
the same. Every coverage point on the line is excluded, or only the arm
named after the line number (``:else``, for the missing ``else`` of an
``if`` whose other arm is reached). Verilator names the arms ``block``,
``case``, ``if``, ``elsif``, ``else``, ``cond_then`` and ``cond_else``. A
``verilator coverage_off`` pragma removes the points of the code that
follows it from the build, and is listed in the same file by the line of the
pragma, with its reason.

Verilator builds
~~~~~~~~~~~~~~~~

The top-level tests share one build of ``tb_top``. Only the signals that the
testbench drives or samples are public, and ``dv/top/tb_top.vlt`` lists
them: the ports and time base of ``tb_top``, the commit, outcome and enqueue
signals of ``cvy_top`` that the release tests watch, and the clock of the
MAC unit, whose scope tells the scenarios that the unit is built in. A test
that reads another internal signal must add it there, or its handle is not
found. With every signal public (``--public-flat-rw``), all logic behind a
net was evaluated again after each write from the testbench, which took half
of the run time of ``test_regs``. The model is compiled at ``-O1`` one file at a time
(``--output-groups 0``), and its construction code at ``-O0``. At ``-O2``
the compiler spent more than half an hour on one file of the clocked logic,
which ``-O1`` compiles in 43 s. The build has no ``--timing``, because
neither ``tb_top`` nor a checker waits on a delay.

The unit testbenches read and drive internal signals, so the unit builds
keep ``--public-flat-rw`` and ``--timing``. In ``make coverage`` they are
compiled at ``-O1``, grouped into as many files as they have build jobs
(``COVERAGE_BUILD_JOBS``, 2). Unoptimized, the egress testbench ran past
the wall-clock limit of 1,800 s.

Every build runs its own make with its own jobs. Under a parent make,
Verilator leaves out ``-j`` and relies on the parent's job server, which
gives no job to a recipe that is not a make call, so the compiles of a build
ran one at a time. The Makefile therefore removes ``MAKEFLAGS`` from the
Verilator command. The top build starts first with ``JOBS`` compile jobs,
and the unit runs fill the other slots.

Run time
~~~~~~~~

The figures below are wall-clock times on eight cores shared with other
work, at a load average of 13 to 30. The top build and the two tests were
measured after each change to the top build.

.. list-table::
   :header-rows: 1

   * - top build
     - build
     - ``test_regs``
     - ``test_routing``
   * - every signal public, ``-O0``, compiles one at a time
     - 2,672 s
     - 101 s
     - 329 s
   * - signals of ``tb_top.vlt`` public, ``-O0``
     - 365 s
     - 133 s
     - 198 s
   * - the same at ``-O2``
     - stopped after 45 min
     -
     -
   * - the same at ``-O1``, as shipped
     - 454 s
     - 73 s (25 s of CPU)
     - 121 s (48 s of CPU)

The run times of the shipped settings are given with the coverage figures
in the README's measured results.

The top-level tests run on Verilator in ``make coverage`` and
``make top-verilator`` only, never in ``make test``, because they do not
fit its aim of ten minutes.

Figures
~~~~~~~

The totals of the latest ``make coverage`` run, its exclusions and the
points left uncovered are given in the README's measured results. The
run reports the figures of every unit as well.

Formal
------

The order and state unit and the release unit are
checked formally with SymbiYosys, which reads the RTL through the slang
front end of Yosys. Each proof has a harness in ``formal/`` that instantiates the unit
at its real sizes, drives its inputs within the unit's contract and holds
the properties. The harness reads the unit's own file list, so a file added
to the unit is picked up. A property is written twice in the harness: as an
immediate assertion for the proof (with ``FORMAL`` defined) and as a
concurrent assertion for simulation. The forwarding, counter and commit
order properties of the order and state unit are also held by the unit's
bound checkers, which the unit tests run. The stuck head, window and
watched entry properties are held by the harness only.

``make formal`` runs every task below in parallel, each in
``build/formal/<task>/`` with its log in ``build/formal/<task>.log``, and
closes with one line per task. The target fails unless every task ends in
a pass. A failed assertion, an induction that does not close, a time-out
(300 s in a route state or counter task, 1,440 s in a commit task and
900 s in a release task, with a ``FORMAL_TIMEOUT`` of 1,500 s around
each) and a missing
status each count as a failure. A failing task names the assertion in its
log, and leaves the counterexample in ``engine_0/trace.vcd`` of its folder
where the engine can write one.

.. list-table::
   :header-rows: 1

   * - task
     - unit
     - properties
     - method
     - result
   * - ``sta_state``
     - ``cvy_sta_state``
     - route state forwarding
     - k-induction, 6 steps
     - proved for every reachable state
   * - ``sta_count``
     - ``cvy_sta_cnt``
     - route counter forwarding and banks
     - k-induction, 6 steps
     - proved for every reachable state
   * - ``sta_commit.order``
     - ``cvy_sta``
     - commit order, exactly once, no stuck head
     - bounded, 32 cycles from reset
     - bounded proof
   * - ``sta_commit.wrap``
     - ``cvy_sta``
     - as ``order``
     - bounded, 40 fixed cycles, then 16 free
     - bounded proof
   * - ``sta_commit.full``
     - ``cvy_sta``
     - as ``order``
     - bounded, 36 fixed cycles, then 16 free
     - bounded proof
   * - ``sta_commit.watch``
     - ``cvy_sta``
     - an entry's reason and end stamp at its outcome
     - bounded, 23 cycles from reset
     - bounded proof
   * - ``rel_release.safety``
     - ``cvy_rel_group``
     - due order within a group, order within a release FIFO, stored
       before release, every calendar entry free or in one FIFO
     - bounded, 13 cycles from reset
     - bounded proof
   * - ``rel_release.unit``
     - ``cvy_rel``
     - once per destination, not before due, order within a source and class
     - bounded, 12 cycles from reset
     - bounded proof
   * - ``rel_release.lost``
     - ``cvy_rel``
     - an entry due is released
     - bounded, 15 cycles from reset
     - bounded proof
   * - ``rel_release.reach``
     - ``cvy_rel_group``
     - a late entry behind an earlier move, a chain and a due-order case
       are reached
     - cover, 13 cycles from reset
     - every cover reached

A bounded proof of N cycles shows that no trace of N cycles from reset,
reset cycle included, violates a property. The induction shows it for
traces of any length. The properties are checked on every cycle's values,
so the last cycle counts too.

Route state forwarding
~~~~~~~~~~~~~~~~~~~~~~

``cvy_sta_state_fv`` drives the route state pipeline directly, at its full
4,184 words. After the sweep it may start one operation in every cycle: a
commit with or without a rate update and a freshness update, an init
command or a read command, with any field values. A commit may be
cancelled in the modify stage (``op_live_s6`` low), as a replay does. The
state index of every operation is one of three distinct indices, each an
arbitrary constant. The rate operands are formed
from an arbitrary start time, cost and burst as the rate stage forms them,
and an operation that updates the rate has a cost no larger than its burst,
because the rate stage sends no update otherwise. The freshness operands
are formed from an arbitrary candidate ``V``, a number of received bits
``F`` from 0 to 32 and a window, as the commit pipeline forms them.

A sequential model holds one word per index, zero after the sweep, and
applies each operation in order as it reaches the modify stage. Its rate
step is the rule of the interface specification written out with signed
differences, and its freshness step the rule of the interface
specification: ``V`` stands when ``V - 2^F <= L < V``, passes when
``V - L`` is within the window, and is written when it stands, passes,
has a good MAC, and the generation and any rate check pass. The proof
shows that the word every operation reads, from the RAM or forwarded,
equals the model's word, and that the value, the generation check, the
rate check, the stand check and (for a candidate that stands) the window
check returned to the commit pipeline equal the model's.

The induction also proves the invariants it needs: the RAM word of each
tracked index equals the model's word unless a write to it is in the write
stage, the sweep has cleared every word below its index, and no operation
runs during the sweep. Because the induction starts from any state that
satisfies them, the length of the sweep does not bound the proof. The
harness reads the unit's read value and RAM words by hierarchical names
(``current_s6``, ``sweep_index``, ``u_state_ram``), and must follow a
renaming of these.

Route counters
~~~~~~~~~~~~~~

``cvy_sta_cnt_fv`` drives the route counters directly, at full size and
with both banks. After the sweep it may start an update (accept or drop)
or a read in every cycle, never both, and a snapshot request may come in
any cycle. The counter index of every operation is one of three distinct
indices, each an arbitrary constant. The model swaps its live bank one
cycle after a snapshot request, counts an update in the live bank and
reads and clears the other one.

.. list-table::
   :header-rows: 1

   * - property
     - rule
   * - no update lost
     - the word an operation reads, from the RAM or forwarded, equals the
       model's word of its bank and index
   * - one bank
     - every operation works on the bank the model gives it
   * - read result
     - a read returns the model's counts two cycles after its read stage,
       and nothing is returned without a read

The induction also proves that the RAM words of both banks equal the
model's words unless a write to that word is in the write stage, which
shows that no update reaches the other bank.

Commit order
~~~~~~~~~~~~

``cvy_sta_fv`` drives channels 0 and 4 within the ingress contract: a key
only with room, a PDU message only for an entry that has its key, an end
message only once every entry it closes has its PDU. Each PDU message
carries a handle that names its channel and the entry's place in the
channel's order. Every lookup is answered in order after a fixed latency of
1 to 4 cycles, an arbitrary constant. State commands come one at a time
and may take any commit slot, and so do route counter reads, one command
or read at a time. Every lookup action names security profile 0, and no
MAC result or candidate arrives, so no entry is secured. Every other field
takes any value.

The route state, the rate stage and the route counters are cut from this
proof: their outputs take any value in every cycle, and both sweeps count
as done at reset. The route state proof above covers the part that is cut.

.. list-table::
   :header-rows: 1

   * - property
     - rule
   * - in order
     - the outcomes of a channel carry its handles in allocation order,
       so no entry is skipped or repeated
   * - allocated
     - no outcome belongs to an entry without a key
   * - complete
     - no entry commits before its key, PDU, end and lookup result are in
   * - not stuck
     - a channel whose oldest entry is complete has its outcome within
       16 cycles
   * - one outcome
     - every outcome writes the reference count of its entry's handle
       (every entry here has one), and no count is written without an
       outcome
   * - reason and stamp
     - for one arbitrary entry, an ingress reason other than ``RSN_NONE``
       is its outcome reason, and an accepted outcome carries its end
       stamp

``order`` starts from reset with every input free. Its bound is set by
the solver time, because the MAC request walk and the replay logic make
each cycle of the unit larger to unroll. ``wrap`` first sends 40 cycles of
fixed messages on channel 4 at full rate, with the lookup answering, then
leaves every input free, so that channel 4 reuses queue indices within
the bound. ``full`` does the same for 36 cycles with the lookup stalled,
so that channel 4 holds as many entries as its room allows when the inputs
are freed.

Release
~~~~~~~

The calendar sizes are localparams of the release unit, so ``cvy_rel_fv``
runs the unit at its full size and the proof is bounded. Outcomes arrive in
any cycle after initialization. An end stamp is at most 32,767 ns old and
no older than the last one of its source in the same epoch, or it carries
the previous epoch. Time advances by 0 to 7 ns in a cycle. One time step
may occur, which jumps to any time, and the epoch follows in the next
cycle. Every class delay is an arbitrary constant from 500 to 20,000 ns.
Times are compared modulo 2^18 ns as in the unit, which is exact here
because no difference within the bound comes near 2^17 ns. The ordering
rule keeps the latest moved entry only until it is due, in the harness as
in the unit's checkers, because a kept entry would look pending again
2^17 ns after its due time.

The sources are 0, 6, 19 and 31 (no such port), the classes 0 and 7, and
the destinations any non-empty set of egresses 0, 6 and 19. The other
calendar fifos and egresses therefore stay at their reset state, which
keeps the proof within its time limit. Two entries and one egress among
those are watched, each an arbitrary choice.

An entry is held when it is delayed, its source is a port and its stamp
carries the epoch that the unit sees one cycle after its arrival.

.. list-table::
   :header-rows: 1

   * - property
     - rule
   * - once
     - an entry reaches an egress only if the egress is one of its
       destinations, and at most once
   * - not early
     - a held entry does not reach an egress before its due time (end
       stamp plus class delay) unless a time step came after its arrival
   * - in order
     - of two held entries of one source and class, the later does not
       reach a common egress before the earlier
   * - not lost
     - an entry that is due, or not held, reaches each destination within
       12 cycles; checked without time steps and without stamps of the
       previous epoch, because the bound does not close in time otherwise

An entry that is already due reaches its egress about 12 cycles after it
arrives at an idle unit, and the first outcome can arrive in cycle 2. The
bounds therefore cover the first one or two releases after reset and no
more.

Not proved
~~~~~~~~~~

- The release timing of the interface specification (within one cycle of
  the due time) needs a calendar filled hundreds of cycles ahead, and the
  release at once of an entry that finds the calendar full needs 4,096
  entries. Neither is within reach of a bounded proof at full size.
- The release bounds reach the first releases after reset only, so a
  fault that shows only once an egress queue or a calendar fifo has held
  several entries can escape them.
- The commit proofs do not reach a queue wrap of channels 0 to 3 (64
  entries), nor commits that the route state or rate check decide, which
  are cut. No entry is secured in them, so the MAC requests, reference
  reads, replays and re-predictions are not covered. The key, action and length of an entry are not followed to its
  outcome.
- The concurrent assertions of the bound checkers are not part of any
  proof; they run in simulation only.

Gate-level simulation
---------------------

``make gls`` runs the netlist of ``make synth`` with the platform's cell
models and the RAM models of ``dv/models``, from unknown values in every
register and memory. The bound checkers are left out, because the signals
they name are gone from the netlist. Two runs make up the target:

- ``test_reset_x`` holds ``rst_n`` low for eight clock edges with idle
  inputs and then checks, in every cycle until 300 cycles after
  ``INIT_DONE`` is read, that every control output is 0 or 1: ``irq``,
  ``apb_pready``, ``apb_pslverr``, the receive readies, the transmit valids,
  ``can_tx_last``, ``can_tx_error``, and the Ethernet ``tkeep``, ``tlast``
  and ``tuser``. Data outputs may be unknown while their valid is low, and
  ``apb_prdata`` outside the last cycle of a read. It also reads
  ``STATUS`` until ``INIT_DONE`` and checks the busy bits on the way.
- ``test_routing.test_ethertype_not_tunnel``, the top-level test as it is,
  with its expected values from the model.

A full-design netlist (1.56 million cells when this was tried) does not
fit this machine's memory in the simulator: both runs were stopped by the
system after 135 s and 983 s, at 10 GB and over 12 GB, before simulated
time began. The netlist is therefore run one unit at a time::

   make gls GLS_UNIT=csr            # optional: GLS_NETLIST=<file>

which takes module ``cvy_csr`` out of the netlist, in which synthesis keeps
every unit as a module of its own, and runs it in place of the unit's RTL,
with the RTL top and the RTL of the other units. The module is written to
``gls/csr/cvy_csr.v`` in the build folder and the two runs to
``gls/csr/reset_x/`` and ``gls/csr/ethertype_not_tunnel/``. Each run
folder holds ``files.f``, in which the unit's RTL top file is replaced by
the module, and ``time.txt`` with the run time and the peak memory of the
simulator.

Synthesis optimizes across the unit boundaries, so the module does not
have the ports of the RTL unit. Its ports are matched to the RTL top as
follows:

- Ports that synthesis split into single bits (``\time_ns[0]`` and so on)
  are gathered into vectors again, as wide as their highest bit. A bit that
  synthesis removed is left unconnected, and an output that ends below the
  top bit of the RTL port drives 0 above it, as Verilog port connections
  do.
- Inputs that synthesis added (``_port0_`` and so on) carry a tie cell or
  a copy of another unit's output bit. They are tied to that constant or
  driven by name from the other unit's port in the RTL top.
- Ports that synthesis removed are kept as unconnected inputs, so the RTL
  top still connects. A removed output was either unused by its readers or
  constant for them. An RTL reader sees it unknown, so an unknown output
  found in such a run is traced back before it is taken as a netlist
  fault.

The runs below took each unit's module from a full-design netlist of
``make synth``, of the RTL named after the table. Each row comes from
``make gls GLS_UNIT=<unit>``, which runs the two tests of a unit side by side, and the time and memory
are those of the run's ``time.txt``. Cells are those of the unit in the
synthesis summary, macros included.

.. list-table::
   :header-rows: 1

   * - unit
     - netlist cells
     - test
     - result
     - run time
     - peak memory
   * - buf
     - 11,318
     - ``test_reset_x``
     - passed
     - 53 s
     - 0.7 GB
   * - buf
     - 11,318
     - ``test_ethertype_not_tunnel``
     - passed
     - 96 s
     - 0.8 GB
   * - csr
     - 51,494
     - ``test_reset_x``
     - passed
     - 376 s
     - 1.6 GB
   * - csr
     - 51,494
     - ``test_ethertype_not_tunnel``
     - passed
     - 558 s
     - 1.7 GB
   * - lkp
     - 70,716
     - ``test_reset_x``
     - passed
     - 324 s
     - 1.8 GB
   * - lkp
     - 70,716
     - ``test_ethertype_not_tunnel``
     - passed
     - 617 s
     - 1.9 GB
   * - ing
     - 95,148
     - ``test_reset_x``
     - passed
     - 948 s
     - 1.9 GB
   * - ing
     - 95,148
     - ``test_ethertype_not_tunnel``
     - passed
     - 1,279 s
     - 1.9 GB
   * - mac
     - 129,215
     - ``test_reset_x``
     - passed
     - 148 s
     - 2.4 GB
   * - mac
     - 129,215
     - ``test_ethertype_not_tunnel``
     - passed
     - 227 s
     - 2.5 GB
   * - rel
     - 205,904
     - ``test_reset_x``
     - passed
     - 1,477 s
     - 4.5 GB
   * - rel
     - 205,904
     - ``test_ethertype_not_tunnel``
     - passed
     - 2,410 s
     - 4.6 GB
   * - sta
     - 390,052
     - ``test_reset_x``
     - passed
     - 544 s
     - 5.7 GB
   * - sta
     - 390,052
     - ``test_ethertype_not_tunnel``
     - passed
     - 849 s
     - 5.7 GB
   * - egr
     - 652,727
     - ``test_reset_x``
     - passed
     - 1,244 s
     - 10.2 GB
   * - egr
     - 652,727
     - ``test_ethertype_not_tunnel``
     - passed
     - 2,186 s
     - 10.0 GB

The rows of the egress come from the full-design netlist of the final RTL,
and those of the MAC unit and the order and state unit from earlier full-design netlists that hold their final RTL. The register
unit's rows are of its RTL before the counter bank change, and the buffer,
lookup, ingress and release rows are of earlier RTL. A first ``rel`` run
of ``test_ethertype_not_tunnel`` under a shortened limit
(``GLS_TIMEOUT=2100``) was stopped and counted as failed, and the run in
the table used the default limit.

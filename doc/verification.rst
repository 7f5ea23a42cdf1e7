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
     - ``lint``, ``elab`` and ``test``
     -
   * - ``make mutants``
     - the mutation table rows of the enabled units
     - ``build/mutants/<id>/``
   * - ``make model``
     - the protocol models (not part of ``ci``)
     - ``build/model/``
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
     - the run that should catch it, ``unit:<name>`` or ``top:<module>``
   * - ``status``
     - ``new``, ``killed``, ``survived``, ``build-error``, ``timeout`` or
       ``stale``

``scripts/mutants.py draw --units "sta rel" --count N --seed S`` adds rows.
It takes the lines of the unit lists that an operator applies to, skips
declarations and reset branches, and draws with ``shuf`` from a byte
stream made from the seed. The operators are: ``==`` and ``!=`` swapped,
``&&`` and ``||`` swapped, ``&`` and ``|`` swapped, ``+ 1`` and ``- 1``
swapped, ``<`` to ``<=``, ``>`` to ``>=``, the low bit of a sized constant
flipped, and an ``if`` condition negated. Half the
rows come from control lines: ``if`` and ``case`` lines and assignments to
a signal named like a control (``_valid``, ``_ready``, ``_en``, ``_we``,
``_sel``, ``_state``, ``_next``, ``_stall``, ``_last``, ``_hit``,
``_done``, ``_full``, ``_empty``, ``_pop``, ``_push``, ``_grant``,
``_req``, ``_ack``, ``_busy`` and a few more, with an optional stage
suffix). The operator of each row is drawn the same way.

``make mutants`` first runs each named test on an unchanged copy of the
tree and stops if one fails. It then applies each row of the units in
``MUTANT_UNITS`` to its own copy of the tree in ``build/mutants/<id>/`` and
runs the named test there. A failed test, including one stopped by the
testbench's own cycle watchdog or by a checker, kills the fault. A build
error and a wall-clock time-out do not, and a row whose line no longer
reads as ``old`` is marked stale.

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

   * - run
     - toplevel
     - output
   * - every unit testbench, as ``make unit-verilator``
     - the harness or ``cvy_<unit>``
     - ``build/unit-verilator/<name>/``
   * - every ``dv/top/test_*.py``, also alone with ``make top-verilator``
     - ``tb_top``, built once for all tests
     - ``build/top-verilator/<module>/``
   * - merge and report
     -
     - ``build/coverage/``

The coverage runs start every variable at zero
(``VERILATOR_RESET_VALUES=0``), where ``make unit-verilator`` draws them from
the seed. Verilator has no unknown value, so a synchronized reset that starts
at 0 never falls and the units see no asynchronous reset before the first
clock edge. Their RAM checkers have no reset term and would fail on the
random enables and addresses sampled at that edge. Starting from an unknown
or random state remains the task of the simulator runs.

Verilator's ``--coverage-line`` places two kinds of points:

.. list-table::
   :header-rows: 1

   * - kind
     - one point for
   * - line
     - the body of every ``always`` and ``initial`` block, each arm of an
       ``if`` that has an ``else`` (an ``else if`` arm included), and every
       ``case`` item, ``default`` included
   * - branch
     - each of the two outcomes of an ``if`` without an ``else``, the
       missing ``else`` included, and each of the two outcomes of every
       ``?:``, in procedural code and in continuous assignments

Every arm of every decision is therefore counted once, under one of the two
figures. A continuous assignment without ``?:`` carries no point, and
expression, toggle and state machine coverage are not collected.

Only the files ``rtl/**/*.v`` are counted. Checkers, harnesses and models
are compiled into the runs but left out of the figures. A point is one
place in the source (file, line, column and kind), and it is covered when
any instance of its module reached it in any run, whatever the instance's
parameters.

``make coverage`` fails when any of these holds:

- a run failed or left no ``coverage.dat``,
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

The text in the middle must still be found on that source line, so an entry
that an edit has moved fails the run instead of excluding another line.
Every coverage point on the line is excluded. A ``verilator coverage_off``
pragma removes the points of the code that follows it from the build, and
is listed in the same file by the line of the pragma, with its reason.

Each Verilator build runs its own make outside the job server, and splits
its C++ code into as many files as it has jobs. The top build is the
longest and starts first with ``JOBS`` compile jobs, while the unit builds
get ``COVERAGE_BUILD_JOBS`` (2) each and run side by side.

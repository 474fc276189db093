Build and verification flow
===========================

Every check of the block is a make target that calls the standard tools:
Verilator and slang for lint, Yosys with ``read_slang`` for elaboration,
Verilator and Icarus Verilog for simulation, SymbiYosys for proofs and the
OpenROAD flow for synthesis and layout. Build output goes under ``build/``
only, in one folder per target. You run the CI set with ``bash .ci/run``.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - In CI
   * - ``make lint``
     - Verilator ``--lint-only -Wall`` and slang on lr_top at full size, at
       ``NPORT=2 NALLOC=8``, and at full size with ``SYNTHESIS`` defined
     - yes
   * - ``make elab``
     - Yosys reads the design with ``SYNTHESIS`` defined, at full size and
       at 2x8, and checks for latches, undriven and multiply driven nets
       and combinational loops
     - yes
   * - ``make test``
     - compiles and runs every registered test, in parallel
     - yes
   * - ``make coverage``
     - merges the coverage data of a ``make test COVERAGE=1`` run and
       checks line, branch and cover-point targets
     - yes, after ``make test COVERAGE=1``
   * - ``make mutants``
     - runs every row of the mutant table against its test
     - yes
   * - ``make formal``
     - runs every proof in ``dv/formal`` that ``long.txt`` does not name
     - yes
   * - ``make formal-long``
     - runs the proofs that ``dv/formal/long.txt`` names
     - no
   * - ``make synth``
     - OpenROAD flow synthesis of lr_top on ASAP7, with the standard cell
       count checked against the limit of 120,000
     - no
   * - ``make unit-timing UNIT=<unit>``
     - synthesis of one unit alone, flattened, timed with its port budgets
       (``scripts/unit_timing.sh``); with ``HIER=1`` the unit keeps its
       submodules apart, as in the per-unit timing of ``make synth``
     - no
   * - ``make pnr``
     - the OpenROAD flow of each unit of ``syn/pnr_units.tsv`` with the
       router and timing checks, then the reset check and the smoke test
       on the gate-level netlist of the reduced lr_top
     - no

Tools
-----

The flow expects Verilator 5.052, Icarus Verilog 13, Yosys 0.69 with
``read_slang``, slang, SymbiYosys and the OpenROAD flow with the asap7
platform at ``$FLOW_HOME``, which the CI script sets to ``/opt/orfs/flow``
when it is unset. The CI script puts ``/usr/local/bin`` ahead of
the older Verilator and Icarus Verilog in ``/usr/bin``, installs a missing
tool from Debian where one is packaged, and fails when a tool that cannot be
installed (slang, a Yosys with ``read_slang``, SymbiYosys, eqy, the
``yices-smt2`` and ``bitwuzla`` solvers) is missing. Scripts set
``TMPDIR=/tmp`` because the ABC step in Yosys can hang on a long temporary
path. When ccache is installed, the C++ of every Verilator image is built
through it with the cache in ``$XDG_CACHE_HOME/linarite-ccache`` (or
``/var/tmp/linarite-ccache``), outside the tree, which makes the mutant
builds, each a copy of the tree with one line changed, mostly cache hits and
lets a fresh clone on the same machine reuse earlier objects. The CI script
installs ccache for that reason.

Tests
-----

A test is registered by one row in a ``tests.tsv`` table anywhere under
``dv/``. Columns are tab separated and a line starting with ``#`` is a
comment.

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - name
     - unique test name, used for its folder in ``build/test``
   * - sim
     - ``verilator`` or ``icarus``
   * - top
     - top module of the testbench
   * - file list
     - ``.f`` file, relative to the repository root
   * - args
     - plusargs for the run, or ``-``
   * - timeout
     - wall-clock limit of the run in seconds
   * - status
     - ``ok``, or ``known`` for a test on the known-issue list

A file list holds ``+incdir+DIR``, ``+define+NAME``, ``-f FILE`` and source
paths, all relative to the repository root. Nested lists are expanded.

Verilator builds with ``--binary --timing --assert -Wno-fatal --x-initial
unique --x-assign unique -O2`` and adds every bound checker in ``dv/sva``.
The C++ of an image is compiled at the ``-Os`` of Verilator's makefiles,
except for the full-size top-level testbench without coverage (``dv/top/top.f``
and the four image lists below), whose C++ is compiled at ``-O2`` (``OPT_FAST`` and
``OPT_GLOBAL``). Its tests take most of the CPU time of the suite, and
``-O2`` cuts their CPU time by about 30% for about half again the compile
time. With the counters of ``COVERAGE=1`` the ``-O2`` code of the block runs
about 40% slower than the ``-Os`` code, so every coverage image, the one of
CI included, keeps ``-Os``. The printed figures are the same at either
level.

A concurrent property that indexes an array makes Verilator copy the whole
array into its sampled state at every evaluation, whatever the index. In a
bound checker, read the element the property compares through a signal of
its own, assigned outside the property. Verilator can fold a narrow signal
of that kind back into the property, so give it the
``/* verilator public_flat_rd */`` comment and check that the generated
header holds no ``__Vsampled`` array of the reference table. Copies of the
reference tables of the ``lr_rpt`` and ``lr_tln`` checkers took about 30% of
the run time of a top-level test.
The run gets ``+verilator+rand+reset+2`` and a fixed seed, so every test
starts from the same random initial state. Icarus builds with ``iverilog
-g2012`` and runs under ``vvp``. Icarus has no concurrent assertions, so
the files under ``dv/sva`` are left out of Icarus builds and the bound
checkers run only in Verilator tests. Tests that share the simulator, top
and sources share one compiled image.

Top-level images
~~~~~~~~~~~~~~~~

Verilator inlines every task of the top-level testbench into the process of
each test group that calls it, and these processes make up about 60% of the
C++ of a full-size image. The Verilator tests of ``dv/top/tests.tsv`` are
therefore compiled into four images of a few groups each, with a file list
each in ``dv/top`` (``top_core_win.f``, ``top_share_fair.f``,
``top_mon_cap.f`` and ``top_closure.f``). The top-level testbench guide
lists the groups of each image. An image holds 56% to 64% of the C++ of a
coverage image with every group, and the four compile side by side.

The table gives the compile time of every Verilator image of
``make test COVERAGE=1`` from an empty compiler cache, measured by
``make test COVERAGE=1 JOBS=3`` with ``HOME`` set to an empty folder,
``CCACHE_DISABLE=1`` and ``TESTS`` set to the test with the shortest time-out
of each image (24 tests, all passed). Every image built with 2 make jobs.
The machine's 8 cores were shared with other builds and tests, and the load
column gives its one-minute load average at the start and the end of each
compile. The two model images were measured again in a second run of their
two tests (``JOBS=2``, 4 and 8 make jobs), after their testbenches got their
coverage counters back. The limit of a compile is 1,200 s.

.. list-table::
   :header-rows: 1

   * - Image (file list)
     - Wall (s)
     - CPU (s)
     - Load
   * - ``dv/top/top_core_win.f``
     - 498.9
     - 269.9
     - 47 to 49
   * - ``dv/top/top_closure.f``
     - 451.9
     - 241.8
     - 47 to 46
   * - ``dv/top/top_mon_cap.f``
     - 316.7
     - 197.2
     - 32 to 46
   * - ``dv/csr/csr_small.f``
     - 303.8
     - 169.8
     - 39 to 52
   * - ``dv/model/model.f``
     - 291.8
     - 138.1
     - 58 to 62
   * - ``dv/top/top_share_fair.f``
     - 287.7
     - 179.2
     - 32 to 47
   * - ``dv/bpl/bpl.f``
     - 269.2
     - 129.2
     - 57 to 56
   * - ``dv/csr/csr.f``
     - 206.6
     - 132.3
     - 32 to 39
   * - ``dv/asg/asg.f``
     - 175.8
     - 93.5
     - 52 to 60
   * - ``dv/mon/mon_full.f``
     - 144.2
     - 70.4
     - 60 to 54
   * - ``dv/mon/mon.f``
     - 121.7
     - 57.6
     - 49 to 57
   * - ``dv/tme/tme_ports4.f``
     - 118.4
     - 52.4
     - 57 to 58
   * - ``dv/qwn/qwn.f``
     - 112.9
     - 53.1
     - 50 to 57
   * - ``dv/map/map.f``
     - 103.7
     - 60.5
     - 45 to 49
   * - ``dv/tme/tme.f``
     - 72.5
     - 39.2
     - 56 to 55
   * - ``dv/common/spram.f``
     - 69.7
     - 27.2
     - 57 to 64
   * - ``dv/model/share.f``
     - 68.6
     - 32.6
     - 58 to 63
   * - ``dv/evq/evq.f``
     - 67.6
     - 31.0
     - 58 to 57
   * - ``dv/rpt/rpt.f``
     - 59.6
     - 32.9
     - 57 to 55
   * - ``dv/rpt/rpt_full.f``
     - 57.6
     - 40.6
     - 52 to 45
   * - ``dv/arb/arb.f``
     - 51.5
     - 34.9
     - 47 to 42
   * - ``dv/common/spram_macro.f``
     - 37.6
     - 18.0
     - 64 to 60
   * - ``dv/common/tpram_macro.f``
     - 37.5
     - 18.1
     - 58 to 58
   * - ``dv/common/tpram.f``
     - 36.5
     - 18.9
     - 60 to 58

Under the same kind of load, the C++ of one coverage image of every group,
with the testbench counters still in, took 642 s with 2 make jobs. Its
largest file, the process of one test group, took 54 CPU seconds at ``-Os``
and 30 at ``-O1``. The
coverage images stay at ``-Os``, because the run time of their tests at
``-O1`` was not measured.

Scheduling
~~~~~~~~~~

The runner compiles each image once and runs all of its tests from that
image. It keeps ``JOBS`` slots busy. A free slot starts the longest waiting
test whose image is built, judged by the time-outs and then by the order of
the tables, or else compiles the next image, the image of the longest test
first. No slot waits for a compile. Every image builds its C++ with the
cores divided by the number of compiles that can run at once, and the images
that carry at least half the test time of the heaviest one share all cores
among them. In a full run at ``JOBS=8`` on 8 cores, that gives 2 make jobs to
each of the four top-level images and 1 to every other image.

Each finished test prints its wall and CPU seconds. Each image prints its
file list, its compile time in wall and CPU seconds, its make jobs and the
one-minute load average of the machine at the start and at the end of the
compile. The run closes with the sums over all tests and all compiles and
with the slowest compile, against its limit of 1,200 s.
Compare runs by the CPU seconds, and at a similar load. On a machine loaded
to three or four times its cores, the wall times of the tests grew three- to
fourfold and their CPU seconds by up to half. The wall time of a test counts
its run only, never the wait for its image.

A test of the top-level testbench that runs for more than about five
minutes on the build machine is split into tests of its cases or seeds
where it runs several cases. The long share tests measure one window of
consecutive DBA cycles each, so they cannot be split without changing the
figure, and they stay whole.

A test passes when its output has exactly one verdict line, and that line
reads ``TEST PASSED: N checks`` with N at least 1, when no line starts with
``ERROR``, ``TEST FAILED``, ``FATAL``, ``%Error`` or ``%Fatal``, when it
exits with status 0, and when it finishes within its timeout. A compile
error, a missing file, a crash, a time-out or a run without a verdict is a
failure, and so is a compile that runs past its limit.

The runner prints a line as each test finishes. It closes with the number
of selected tests that ran and with ``N passed, N failed``, and a selected
test that never ran counts as failed. Tests marked ``known`` run and are
reported on their own lines. A known test that fails a check (an ``ERROR``
or ``TEST FAILED`` line, a failed assertion or a ``$fatal``) in a run that
ends on its own does not fail the target. A known test that times out,
crashes, ends without a verdict, has no file list or no image fails the
target like any other test, because its issue was never reached, and one
that passes is reported as ``known issue now passes``. The target fails
when any other test fails or when no test outside the known-issue list ran.
You select tests by name pattern or by ``dv`` folder::

    make test TESTS='bpl_*'
    make test UNIT=arb

Logs are in ``build/test/<name>/run.log`` and
``build/test/_compile/<image>/compile.log``. Set ``TEST_BUILD`` to use
another folder, for example when two people run tests in one tree.

Coverage
--------

``make test COVERAGE=1`` runs the selected tests as ``make test`` does,
but builds every Verilator image with ``--coverage-line --coverage-user``
in ``build/coverage/test``, apart from the normal images, and each
Verilator test writes its own ``coverage.dat`` there. A coverage image also
reads ``dv/coverage/testbench.vlt``, which turns the counters off in every
file under ``dv/`` except the bound checkers in ``dv/sva`` and the two model
testbenches. The report reads only the points under ``rtl/`` and the cover
properties, and counters in the testbench processes made the C++ of the
top-level image about 9% larger. The model tests run no RTL, so their
testbenches keep their counters to avoid a data file without a point. A Verilator test that
ends without writing the file fails, a known test included. Icarus tests
run unchanged and add no data. Under the same seed, a coverage image can
draw another random stimulus than the normal image of the same test, so
some unit tests with random stimulus (in ``dv/csr`` and ``dv/mon``) print other figures than
under ``make test``. Their checks and the pass rule are the same, and the
figures of the README come from ``make test``. You can add tests to the data with
further runs, because each test folder keeps the data of the test's latest
coverage run::

    make test COVERAGE=1 TESTS='top_*'
    make coverage

``make coverage`` checks that every registered Verilator test left data,
merges the data with ``verilator_coverage``, keeps the points under
``rtl/``, removes the exclusions of ``dv/coverage/exclusions.tsv`` and
prints, per unit and in total, the line and branch figures, the largest
runs of missed lines and the count of each cover point of the test plan. Its output is in
``build/coverage``: the merged data, an lcov file, the annotated sources
in ``annotate/`` (a missed point is marked ``%000000``), and the missed
lines and branches in ``missed_lines.txt`` and ``missed_branches.txt``.

The figures are defined on the points that Verilator 5.052 places with
``--coverage-line``.

.. list-table::
   :header-rows: 1

   * - Figure
     - What is counted
   * - line
     - every source line under ``rtl/`` that a point spans, as the
       ``DA`` records of ``verilator_coverage --write-info`` give them. A
       line is hit when any point spanning it counted at least once.
   * - branch
     - every arm of an ``if`` (the implicit ``else`` included), every
       ``case`` item (``default`` included) and both arms of every
       ``?:``, which are the points with the comment ``if``, ``else``,
       ``elsif``, ``case``, ``cond_then`` or ``cond_else``. An arm is
       counted once per source position, and it is hit when its point
       counted at least once in any instance, parameter set or test.
   * - cover point
     - a ``cover property`` of a bound checker in ``dv/sva``, named by
       its label. Every name in the first column of the cover point
       table of the test plan must be hit at least once.

Verilator files some arms under the type ``branch`` and others, such as
``case`` items and the arms inside ``else if`` chains, under the type
``line``, so the script sorts points by comment, not by type. Statement blocks outside
an arm count as lines only. Code that the build does not elaborate, such
as the macro branch of the RAM wrapper in a build without ``SYNTHESIS``,
has no points and does not count.

The target is 90% of lines and 90% of branches in total, over all units,
and every cover point of the test plan hit. The unit figures show where
the gaps are.

An exclusion is one row of ``dv/coverage/exclusions.tsv`` with four tab
separated columns: the file, the lines (``N`` or ``N-M``, or ``-`` to
select by pattern), a text and the reason. With line numbers the text
must appear on the first line, so that an exclusion that has drifted from
its code fails. With ``-`` the text is a regular expression, and every
line of the file that it matches is excluded. Every point that starts on
a selected line is removed from both figures. Code is excluded only when
no input can reach it in the shipped design, never because no test
reaches it.

The report script, ``scripts/coverage_report.py``, exits with one of three
codes. Note that make itself exits with 2 whenever a recipe fails, so CI
calls the script directly to tell the codes apart.

.. list-table::
   :header-rows: 1

   * - Exit code
     - Meaning
   * - 0
     - every target met
   * - 2
     - the check ran and a target was missed. Each miss is printed on a
       line starting ``coverage target missed`` and written to
       ``build/coverage/misses.txt`` by the text that names it: the cover
       point (``cp_wait_emission``) or the figure as printed
       (``line coverage 88.5%``, ``branch coverage 89.2%``).
   * - 1
     - the check cannot run: a registered Verilator test without data, a
       data file without points, a data or lcov line that does not parse,
       an unknown kind of point, no line or no branch point left after the
       exclusions, an exclusion without a reason or matching no point, a
       cover point of the test plan that is in no checker, or a failing
       ``verilator_coverage``

CI fails on exit code 1 always. It removes ``misses.txt`` before the
report runs, and it passes exit code 2 only when the report printed as many
misses as ``misses.txt`` holds and the known-issues section of the README
quotes every line of ``misses.txt`` as a whole word, so a listed miss
passes while a new miss, a fall to another figure or a cover point whose
name only begins like a listed one fails the run.

Lint and elaboration
--------------------

Lint fails on any Verilator warning that is not waived and on any slang
warning. Waivers live only in ``rtl/lint/verilator.vlt``, each with its
reason. The synthesis build lints the macro branch of the RAM wrapper with
the macro simulation models from ``dv/macros`` in place of the macros.

``make lint`` also runs ``scripts/check_docs.py``, which checks the test
plan and the design review against the test tables, the bound checkers and
the proofs. Every test of ``dv/**/tests.tsv`` and ``dv/top/long.tsv`` must be
named in exactly one row of the tables under "Registered tests" in the test
plan, and a row's status begins with "known issue" exactly when its tests
have status ``known``. In both documents a double-backquoted name that
starts with a unit prefix (a folder name under ``dv/`` or the first word of a
registered test) and an underscore must be a registered test. A pattern
such as ``evq_*``, also one in ``TESTS='...'``, must match at least one, and
a count written as "the N ``PATTERN`` tests" must equal the number of tests
that the pattern matches. A name that
is an identifier in the RTL (``map_standby_busy``) is taken as a signal and
skipped, except in the registered-test tables. Every ``cp_`` name must label
a cover property in ``dv/sva``, and every such label must be in the cover
point table of the test plan. Every ``dv/formal/*.sby`` file must be named in
the test plan or in this guide, and every proof file named must exist. The
check prints a count for each kind of check and one line per mismatch. It
exits with 1 on a mismatch and with 2 when a file is missing or a line
cannot be parsed, and either fails the lint. ``python3 scripts/check_docs.py
--help`` gives the rules in full. When you add, rename or remove a test, a
cover point or a proof, change the documents in the same commit.

Elaboration reads the fakeram Liberty files of the platform as blackboxes,
so the macro branch of the RAM wrapper is elaborated. It fails on a latch
after ``proc``, on an undriven net that is read anywhere in the design, and
on anything that ``check -assert`` reports after flattening (undriven or
multiply driven nets and combinational loops). Driver conflicts are counted
after clean-up only, because a loop variable shared by two always blocks
shows as multiply driven before it. The report groups the problems by net,
and the full lists are in ``build/elab``.

RAM macros
----------

Under ``SYNTHESIS``, lr_spram maps an array of more than 4,096 bits onto
ASAP7 fakeram macros and keeps smaller arrays in flops. A constant function
of ``DEPTH`` and ``WIDTH`` picks the macro with the fewest bits, counting
each tile as 8,192 bits more so that a few large macros win over many small
ones. Macros are placed side by side for width, with unused columns tied
low, and stacked for depth, with the address decoded into the chip enables
and the read data selected by the row registered at the read.

.. list-table::
   :header-rows: 1

   * - Array
     - Macros
   * - 1024x32
     - four fakeram7_256x32
   * - 1024x64
     - four fakeram_256x64
   * - 512x54
     - two fakeram_256x64
   * - 2048x64
     - two fakeram7_2048x39 side by side
   * - 4096x60
     - four fakeram7_2048x39, two by two
   * - 4,096 bits or less
     - flops

The platform ships no simulation models of the macros, so ``dv/macros``
holds models with a registered read, as the Liberty files describe. The
wrapper tests (``spram_*``) run one random sequence on the behavioural and
on the macro branch for each size above and compare both, cycle by cycle,
with a reference array in the testbench.

Synthesis and layout
--------------------

``syn/config.mk`` and ``syn/constraint.sdc`` drive the stock OpenROAD flow
on asap7 at 400 MHz (2,500 ps), with the slang front end, ``-noabc``, the
slow and fast corners (WC and BC) and the fakeram macros as additional
LEF and Liberty files. The sources come from ``rtl/lr_top.f``.

The clock carries an uncertainty of 25 ps of jitter for setup and, until
the clock tree is built, 60 ps of skew for setup and hold. The flow reads
the constraint file a second time before clock tree synthesis
(``PRE_CTS_TCL``), and that read leaves only the jitter, because the
propagated clock then carries the real skew. Every input except the clock
is driven by a ``BUFx2_ASAP7_75t_R``, and every output carries a load of
2.04 fF, four input pins of that buffer, for its fanout in the next unit.

The ports of lr_top face the line card with 40% of the period outside the
block on each side. A unit laid out alone faces other units, and the
constraint file gives every connection between two units the time after
the clock edge at which the driving port is valid. The driver's output
delay is the period less that time, and the receiver's input delay is that
time plus 60 ps of wire less the jitter, because both unit runs charge the
jitter and the assembled path pays it once. The two delays of a connection
therefore add up to 2,535 ps, and a path from a flop in one unit to a flop
in the next fits in the period when both runs meet their budgets. A
connection without an entry in the table of the file splits the period
evenly (valid at 1,232 ps). Several outputs are combinational from inputs
(the job fields and slice grants of lr_arb, the busy flags of lr_map, the
FS ready of lr_rpt and the replay readies of lr_tme), so the
table gives the ports along each such chain their own valid times, split
in proportion to each unit's delay in the hierarchical synthesis, with the
reason for every row. The report slice request of lr_rpt leaves a
register, so the used-word ready and the report slice grant meet in lr_rpt
and not in lr_arb. The configuration slice requests of lr_csr leave
registers too, so a slice grant starts from flops of lr_csr and of lr_asg.
Unit ports that are wired to ports of lr_top take the block's delays.
Every port also has a minimum input delay of 50 ps and a minimum output
delay of -50 ps.

``make synth`` runs the flow up to synthesis twice at the same time. The
run in ``build/synth`` flattens the design as the flow does by default, and
its standard cell count, without macros, is the figure checked against the
limit of 120,000. The run in ``build/synth_hier`` keeps every module and
gives the standard cells of each unit, submodules included. Its total is
higher than the flat count, because no logic is optimized across module
boundaries. OpenSTA then times the flat netlist at the slow corner (WC) at
400 MHz, before placement, with ideal clocks and no wire parasitics. Only
data pins are timed, because the reset tree is buffered only after
placement, so the path from ``rst_n`` is false and recovery and removal
checks are off. The target prints the worst setup slack and the worst
endpoint of each unit among the 5,000 worst endpoints. It then times each
unit of the hierarchical netlist alone, with the port budgets of its layout
run, and prints its worst setup slack and path. It fails when either
flow fails, the count is over the limit, the report has no cell count,
cells are left unmapped, a timing run fails or a worst setup slack, of the
flat netlist or of a unit, is negative. To time one unit without the whole
block, ``scripts/unit_timing.sh lr_rpt`` synthesizes that unit alone
(flattened, in ``build/ut_lr_rpt``) and prints its cell count and its
worst setup slack with the same budgets.

At about 280,000 cells the whole block is too large for the flow on the
build machines, which route about 30,000 cells an hour, so ``make pnr``
lays out the block unit by unit. Every row of ``syn/pnr_units.tsv`` names
a unit and the top-level parameters of its run, and every run uses the same
``syn/config.mk`` and ``syn/constraint.sdc`` with the unit as
``DESIGN_NAME``. Units of more than 40,000 cells at the shipped sizes,
counted by ``make synth`` with the hierarchy kept, run with one port (lr_asg
only). The pin placer puts pins
two tracks apart, the default of the flow, on every unit. lr_evq, lr_tln,
lr_mon, lr_map, lr_rpt and lr_asg get a floorplan of their own in
``syn/config.mk`` (lower core utilization and placement density, a wider
macro halo for all but lr_evq), because their macros left too little room
for routing or for legal placement at the defaults, and the file gives the
reason beside each setting. lr_map, lr_rpt and lr_asg also start their rows
3 um from a macro, where its halo ends. The platform's 2 um leaves row
pieces of 1 to 2 um in the gaps between macros and at the core edge, which
hold only end caps, and the power grid can drop the vias between such a
piece and its one VSS stripe. The final report of the flow then stops at
its power-grid check (PSM-0069). lr_tln repairs hold to 20 ps over zero
(``HOLD_SLACK_MARGIN``), because the register-file macros of its FIFOs have
one Liberty view for both corners and detailed routing takes a few
picoseconds of the slack that the repair leaves. Port delays are timed from the clock
pin of one of the design's own flops. It stands for the flop at the other end of the port,
which sits on the same clock tree, so once the clock is propagated the
insertion delay is on both sides of a port path and no false hold is
repaired at the inputs. Each run lands in ``build/pnr_<unit>``, and
``scripts/pnr_check.py`` reads its metrics and final database. It checks
that every signal net is routed, that the router left no DRC violation and
that the finishing metrics, which take the worst of the slow and fast
corners, show no negative setup or hold slack. It then times the final
database again at each corner on its own, with the written constraints and
the extracted parasitics of the flow, prints the worst setup and hold slack
of each corner and fails on a negative one. It also fails when a port of
the written constraints lacks a minimum or a maximum delay. It closes with
the flow's run time, summed over its steps, and the peak memory of its
largest step. A missing metric, a database that cannot be read, a corner
without Liberty files, a check that does not run or a line of its output
that does not parse fails the target, and so does a slack that is not a
finite number, which OpenSTA prints as ``INF`` when no path is timed. A
missing or empty layout table fails the target too.
``PNR_UNITS=lr_arb,gate`` runs a subset, and the target then fails with a
note that the run was not complete. A name in ``PNR_UNITS`` that is not in
the table also fails it.

Detailed routing takes most of the memory of a run, and far more in units
whose die is mostly macros than the cell count suggests. lr_arb peaks at
1.8 GB, but lr_tme (10,241 cells and 16 macros) had reached 7.9 GB in the
first pass of detailed routing when the machine ran out of memory, and
lr_map (10,283 cells and 20 macros) peaks at 14.9 GB on four threads
(``make pnr PNR_UNITS=lr_map``). Set
``NUM_CORES`` to the cores a run may use, and run such units one at a time
on a shared machine.

The last step, ``scripts/gate_sim.sh``, synthesizes lr_top with the sizes
of the Icarus testbench (2 ports, 64 allocations, 16 ONUs, 64 grants and
32 bursts) in ``build/gate`` and runs two tests on the netlist, and a third
on request. Synthesis and the Verilator build use two cores, because the
layout runs share the machine.

The reset check (``+test=reset_state``) runs in Icarus with the ASAP7 cell
models of the flow and the macro models of ``dv/macros``. Icarus starts
every net unknown, and the test checks that every control output is known
in each of the first 64 cycles after reset and after the initialization
sweep, so it shows that the netlist leaves reset in a known state. Every
flop and macro starts unknown in this test, those of the power-up list
below included.

The smoke test runs with the arguments of ``top_smoke_iv`` (seed 1,
frames of 10,000 cycles with the cut-off at cycle 8,000) for the test's
full 10 frames, with every check of the RTL run: the register reads, each
map compared with the reference model, the bursts and timeline events of
the monitors and the framer checks. It runs in Verilator, because Icarus
runs this netlist at about 10 cycles a second beside the layout runs, so
the 119,000 cycles of the test would take over three hours. Verilator
cannot run the user-defined primitives of the cell models, so Yosys first
reads the cells' functions from their Liberty files and flattens the
netlist onto generic gates, with the macros kept as instances of their
models. The build splits files and functions, compiles without gcc
optimization and keeps loops rolled (``--unroll-count 1``), because at the
reduced sizes Verilator otherwise unrolls the loops of the model into one
test process of about 600,000 lines of C++. The run starts from random
initial state with the seed of every other Verilator test (7). With seed 1
the same build fails in the first cycle after reset, in the reference
model: the flag of a pending used map (``use_due``) is not cleared at
reset, and the model checks a map that does not exist.

The figures below were measured by ``make pnr`` with ``PNR_UNITS=gate``,
which took 43 minutes in all beside two layout runs and other builds that
kept the load of the machine's 8 cores between about 20 and 37. The peak
memory of synthesis is the flow's own figure for its Yosys step.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
     - Peak memory
   * - synthesis (116,352 standard cells and 50 macros)
     - done
     - 1,201 s
     - 875 MB
   * - reset check in Icarus
     - passed, 99 checks
     - 72 s
     - 529 MB
   * - flattening onto 312,473 generic gates and 17,525 flops
     - done
     - 119 s
     - not measured
   * - Verilator build
     - done
     - 1,111 s
     - 2,921 MB
   * - smoke test, 10 frames
     - passed, 1,007 checks, 11 maps compared on each port, none
       mismatched
     - 41 s
     - 14 MB

Each step has a time limit (``LR_GATE_RESET_LIMIT``,
``LR_GATE_BUILD_LIMIT`` for the Verilator build and
``LR_GATE_SMOKE_LIMIT``, an hour each by default, and ``LR_GATE_X_LIMIT``
for the smoke test from X, four hours by default), and ``LR_GATE_NETLIST``
runs the tests on an existing netlist instead of synthesizing one.
``LR_GATE_VERILATOR=0`` leaves out the flattening, the Verilator build and
its smoke test. The script then fails after the Icarus tests with a note
that the run is not complete.

Smoke test from X
~~~~~~~~~~~~~~~~~

Set ``LR_GATE_X_FRAMES`` to a number of frames to run the smoke test in
Icarus as well, with the image and the cell models of the reset check, for
that many frames. Every flop and macro starts unknown, except the flops of
the arrays in ``dv/gate/power_up.tsv``. ``dv/gate/power_up.py`` finds them
in the netlist and forces the D pin of each to a seeded 0 or 1 for the
first clock edge (``LR_GATE_POWER_UP_SEED``, 1 by default), which is what
a flop holds on a chip after power-up. The script fails when an array of
the list has no flop in the netlist.

The list holds the ONU table and the order table of the planner ingest
(``lr_bpl_ingest``), which the RTL never clears. An ONU counts as seen in
a plan only when the burst order stored in its ONU-table entry is below the
plan's count of bursts and the order-table entry at that order names the
ONU back. Every order-table entry below the count was written in the same
plan, so the test gives the same answer whatever the tables held after
power-up. The netlist cannot show that from X, because its comparator
returns X for an entry that was never written, even while the count is 0.
With ``LR_GATE_POWER_UP=0`` the arrays start unknown as well, and the smoke
test fails as follows. The cycles are those of the test log, and the steps
between them were traced through the netlist from a waveform of the run.

.. list-table::
   :header-rows: 1

   * - Cycle
     - What becomes unknown
   * - 575
     - the first record of the first fallback-build plan after the commit
       reads unwritten entries of both tables, and the list head
       (``head_slot_q``), the free pointer and the order count of the
       ingest become unknown
   * - 652 to 661
     - the walk of that plan (``lr_bpl_walk``)
   * - 662
     - ``bpl_done`` and ``bpl_done_ok`` of lr_bpl
   * - 663
     - the commit state of port 0 in lr_csr (``state_q``), so the
       ``PENDING``, ``PHASE`` and ``RESULT`` fields of ``COMMIT_STATUS``
   * - 671
     - the level, overflow flag and interrupt of the event queue of port 0
   * - 696
     - the first poll of ``COMMIT_STATUS`` returns unknown phase and result
   * - 904
     - ``EVQ_STATUS`` of port 0 reads ``00000XXx``

The RTL simulation does not show this, because an ``if`` statement takes
the unknown comparison as false, which is the answer that every power-up
state gives. The block does not depend on state that reset leaves
undefined here, and the read multiplexers of the register file are not
involved. The tables are flops in the netlist, not macros, so the macro
models are unchanged. Add an array to the list only when no 0 or 1 that
it holds after power-up can change what the block does, and give that
reason in its row.

``make pnr`` with ``PNR_UNITS=gate``, ``LR_GATE_X_FRAMES=2`` and
``LR_GATE_VERILATOR=0``, on the netlist of the table above and with the
power-up values of seed 1, passed the reset check in 85 s and the smoke
test from X in 5,476 s (38,750 cycles, about 7 a second beside two layout
runs and a CI run, peak memory 528 MB). The test made 413 checks, the
commit was admitted and read back with a known result, and 3 maps of each
port were compared with the reference model, none mismatched. The target
itself failed, as it must, with the note that the Verilator step was left
out. The full 10 frames were not run in Icarus.

Proofs
------

``make formal`` runs each ``dv/formal/*.sby`` file with SymbiYosys in
``build/formal``, ``JOBS`` files at a time, and passes only when every task
that the file names ends in PASS. SymbiYosys runs the tasks of one file side
by side, whether a file holds one proof task and its cover or splits its
properties over several proof tasks. A task line may name tags after the
task, and an option line that begins with a tag applies to every task that
carries it, so the runner reads the mode and depth of each task through its
tags. A failed, undecided or unknown result, a
task without a status file, a proof that runs past one hour or an empty
selection fails the target. The runner prints a line as each proof starts
and ends, with its wall time and the verdict of each task, and each verdict
states whether the proof is unbounded (mode ``prove``), bounded to a depth
(mode ``bmc``) or a cover within a depth. A file whose name ends in ``_bmc``
and a number must hold bounded proofs to exactly that depth, and any other
file must hold no bounded proof, otherwise the file fails. You run a
subset with the runner's ``--proofs`` option, for example
``python3 scripts/run_formal.py --proofs lr_qwn_queue.sby``.

The files named in ``dv/formal/long.txt`` are left out of ``make formal``
and run with ``make formal-long`` instead, under the same rules. Only
``lr_bpl_window_bmc24.sby`` is named there. At 8 grants and 8 bursts it
reaches its depth of 24 in about half an hour, longer than the whole budget
of ``make formal`` in CI. Every proof, its bound or engine,
its run time and the deliberate test bugs that it caught are listed in the
formal proofs README next to the proofs. Each proved property is also
written as a concurrent assertion in the bound checker of its unit, so that
the Verilator tests of ``make test`` check it on every cycle they run.

Mutants
-------

The mutant table and its scripts are described in the Mutants guide next
to the table in ``dv/mutants``. ``make mutants`` runs ``JOBS`` builds at a
time and gives each equivalence proof the same number of solver jobs, so
you set ``JOBS`` to the cores that the run may use. It closes with
``N killed, N proved equivalent, N waived, N not killed`` and fails on a
survivor that is neither proved equivalent in the same run nor waived. A
survivor is a row whose test ran to a pass on its mutant. A row whose line
has moved, whose mutant does not build, or whose test timed out or crashed
fails even when it is waived or listed for a proof, and the message of a
moved row gives the line that now holds its text, so that the row can be
renumbered. A proof counts only when it is unbounded, either by eqy with
k-induction on every partition or by abc pdr on a miter of both copies from
reset, and only when the proof flow first gives the expected verdict on its
own check faults.

The baselines of the longest tests start first, and the rows of a test
start as soon as that test has passed on the unmutated RTL, without waiting
for the other baselines. The simulation of a mutant stops at the first line
that kills it (a ``TEST FAILED`` or ``ERROR`` line, a failed assertion or a
``$fatal``), because the rest of the run cannot change the verdict, and its
log then ends with ``stopped at the first failed check``. A mutant whose
test would hang after such a line is therefore killed, not timed out. A run
without such a line goes to its end, so a survivor, a crash or a time-out
is judged on its whole run.

CI
--

``bash .ci/run`` works from a fresh clone with an empty ``HOME`` and no
input. It checks the tools, then runs ``make lint``, ``make elab``,
``make test COVERAGE=1``, ``make formal``, ``make coverage`` and
``make mutants``. The suite runs once, and its coverage run gives both the
test results and the coverage data. Every target runs even when an earlier
one fails, and the script fails at the end when any of them failed. An
empty or missing mutant table fails ``make mutants`` and with it the run.
The script prints the time of every target, and a passing run closes with
the summary line of ``make test``.

The whole run must take less than half an hour on the 8-core build machine.
``make lint``, ``make elab``, ``make formal`` and ``make mutants`` start in
the background and run beside the test run, each into its own log
(``build/ci_lint.log`` and so on), and the script prints the logs and their
own run times once the test run and the coverage report are done. The test
run compiles its images first, and every compile has its limit of 1,200 s,
so everything beside it runs at a lower priority: lint, elaboration and the
proofs under ``nice -n 5``, and the mutants under ``nice -n 10``, so that
they use the cores that the test run leaves idle while its last long tests
finish and do not slow those tests down. The
longest top-level test and the compile of the top-level image before it set
the shortest possible test run, and the CPU time of the suite divided by
the cores sets the other bound.

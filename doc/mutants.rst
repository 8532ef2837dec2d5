=============
Mutant Table
=============

1. Mutants
==========

A mutant is a deliberate test bug. It changes one line of the RTL, and it is
applied only to a copy of the tree, never to the design itself and never
through a switch in the product. A mutant is killed when the test named for
it fails on that copy, so the table measures whether the tests notice a fault
in the lines they are meant to cover.

The table is kept in dv/mutants/mutants.tsv. Each row holds an identifier, the
file, the line number at the draw, the kind (control or datapath), the
operator, the old text, the new text, the test target and the status. A row is
found again by its old text alone, so edits elsewhere in a file do not lose
it. An empty new text means that the line is removed. The header of the table
records the commit the lines were drawn from, the seed and the shuf version.

2. Drawing
==========

2.1 Candidate Lines
-------------------

Lines are drawn from the units that qld_top instantiates: qld_intake,
qld_sched, qld_llrmap, qld_seq, qld_ctxmem, qld_cnu, qld_perm, qld_rotator,
qld_vnu and qld_out. The package, the RAM wrapper and the top-level wiring
are not drawn from. A candidate line holds logic, which means a continuous or
procedural assignment, a return value, a branch condition or an instance port
expression with an operator. Lines inside a Checks or Unused section, inside
a synthesis-off region, or in port lists, declarations and loop headers are
not candidates. A line whose text occurs twice in its file is not a candidate
either, because it could not be found again by its text. A candidate must
also admit at least one operator of section 2.3.

2.2 Control and Datapath
------------------------

A line is control when it is a branch condition, or when the name of the
signal it assigns contains one of the control words of draw.py as a whole
word between underscores. Index expressions are dropped from the name first,
and for a struct member only the last field counts. The control words name
handshakes, flags, states, pointers, picks and the bank S sequence (for
example valid, ready, state, pend, ptr, pick, drain and restore). A return
value counts under the name of its function. Every other line is datapath.

2.3 Operators
-------------

Each operator acts on the first place in the expression where it applies,
outside index brackets, cast widths and replication counts. Table 1 lists the
operators.

.. table:: Table 1. Mutation operators

   ===================  ======================================================
   Operator             Change
   ===================  ======================================================
   invert-condition     A branch condition c becomes !(c)
   drop-negation        A logical negation is removed
   eq-ne                == becomes != and != becomes ==
   and-or               && and || swap, and so do binary & and |
   add-sub              Binary + and - swap
   swap-ternary         The two results of a ?: swap
   relational-boundary  < and <= swap, and so do > and >=
   off-by-one           A literal compared against grows by one
   flip-constant        1'b0 and 1'b1 swap, and so do '0 and '1
   drop-reset           An assignment in a reset branch is removed
   ===================  ======================================================

2.4 Draw
--------

The pools of control and datapath candidates are sorted by file and line, and
shuf draws 15 lines from each. The random source of shuf is a byte stream of
SHA-256 digests of the seed, the pool name and a counter, so the same commit
and seed always give the same rows. Each drawn line then gets one operator,
drawn by shuf in the same way from the operators that apply to it.

The first draw was made from the RTL at commit ce0d9fb with seed
qld-mutants-1. The table was committed before any mutant was run. A row leaves
the table only when it does not build or its old text is gone from its file,
and a later draw (draw.py with a higher draw number) only adds rows, never on
a line that the table already holds.

2.5 Test Targets
----------------

A line of qld_cnu is run against unit-cnu, a line of qld_perm or qld_rotator
against unit-perm, and a line of qld_vnu against unit-vnu. For the other
units, a line in a reset branch is run against top-z64-reset, a line of the
qld_intake register file against top-regs, and every other line against
top-z64-random.

3. Runs
=======

make mutant-ID applies one row to a copy of the tree in OBJ/mutants/ID,
builds the test's executable there with OBJ inside the copy, and then runs the
test target. make mutants runs every row whose unit is listed in MUTANT_UNITS
of dv/mutants/mutants.mk. A unit joins that list in the landing where its own
tests first pass. MUTANT_RECORD=1 writes each result into the status column.

Table 2 gives the results that a run records.

.. table:: Table 2. Run results

   ==========  ============================================================
   Result      Meaning
   ==========  ============================================================
   killed      The test failed, including a stop by its cycle watchdog
   survived    The test passed with the mutant applied
   no-build    The copy did not build. The row leaves the table
   gone        The old text is no longer in the file. The row leaves the
               table
   timeout     No result within MUTANT_TIMEOUT seconds of wall-clock time
               (600 by default). This is not a kill
   ==========  ============================================================

A survivor must get a new test that kills it, or be proved equivalent with
eqy or mcy. At most two survivors may be waived, each with its reason. The
status column then reads equivalent or waived, and make mutants accepts that
row surviving.

4. Results
==========

No mutant has been run yet. Table 3 lists the rows of the first draw.

.. table:: Table 3. Mutant results

   ===  =================  ========  ===================  ==============  =======
   ID   Line               Kind      Operator             Test            Result
   ===  =================  ========  ===================  ==============  =======
   m01  qld_intake.sv:279  control   drop-negation        top-regs        Not run
   m02  qld_intake.sv:345  control   and-or               top-regs        Not run
   m03  qld_cnu.sv:490     control   and-or               unit-cnu        Not run
   m04  qld_sched.sv:381   control   eq-ne                top-z64-random  Not run
   m05  qld_intake.sv:145  control   invert-condition     top-regs        Not run
   m06  qld_sched.sv:183   control   and-or               top-z64-random  Not run
   m07  qld_intake.sv:337  control   invert-condition     top-regs        Not run
   m08  qld_sched.sv:738   control   drop-reset           top-z64-reset   Not run
   m09  qld_seq.sv:99      control   swap-ternary         top-z64-random  Not run
   m10  qld_intake.sv:346  control   flip-constant        top-regs        Not run
   m11  qld_sched.sv:267   control   and-or               top-z64-random  Not run
   m12  qld_intake.sv:141  control   eq-ne                top-regs        Not run
   m13  qld_sched.sv:171   control   flip-constant        top-z64-random  Not run
   m14  qld_out.sv:128     control   flip-constant        top-z64-reset   Not run
   m15  qld_intake.sv:282  control   and-or               top-regs        Not run
   m16  qld_out.sv:212     datapath  drop-reset           top-z64-reset   Not run
   m17  qld_intake.sv:379  datapath  drop-reset           top-z64-reset   Not run
   m18  qld_out.sv:96      datapath  and-or               top-z64-random  Not run
   m19  qld_sched.sv:269   datapath  swap-ternary         top-z64-random  Not run
   m20  qld_out.sv:314     datapath  drop-reset           top-z64-reset   Not run
   m21  qld_ctxmem.sv:255  datapath  flip-constant        top-z64-reset   Not run
   m22  qld_out.sv:276     datapath  flip-constant        top-z64-reset   Not run
   m23  qld_llrmap.sv:93   datapath  drop-reset           top-z64-reset   Not run
   m24  qld_sched.sv:666   datapath  eq-ne                top-z64-random  Not run
   m25  qld_sched.sv:318   datapath  flip-constant        top-z64-random  Not run
   m26  qld_out.sv:211     datapath  drop-reset           top-z64-reset   Not run
   m27  qld_vnu.sv:200     datapath  flip-constant        unit-vnu        Not run
   m28  qld_sched.sv:694   datapath  flip-constant        top-z64-random  Not run
   m29  qld_cnu.sv:396     datapath  drop-reset           unit-cnu        Not run
   m30  qld_seq.sv:173     datapath  flip-constant        top-z64-random  Not run
   ===  =================  ========  ===================  ==============  =======

5. Survivors
============

There are no survivors yet, because no mutant has been run.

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

3.1 Tests
---------

make mutant-ID applies one row to a copy of the tree in OBJ/mutants/ID,
builds the test's executable there with OBJ inside the copy, and then runs the
test target. make mutants runs every row whose unit is listed in MUTANT_UNITS
of dv/mutants/mutants.mk. A unit joins that list in the landing where its own
tests first pass and every one of its rows is killed, proved equivalent or
waived. MUTANT_RECORD=1 writes each result into the status column, which is
the only field of a row that a run may change.

Table 2 gives the results that a run records.

.. table:: Table 2. Run results

   ==========  ============================================================
   Result      Meaning
   ==========  ============================================================
   killed      The test failed, including a stop by its cycle watchdog or
               by an assertion
   survived    The test passed with the mutant applied
   equivalent  The test passed, and eqy proved the mutant equivalent to the
               design (section 5)
   waived      The test passed, and the row is waived with a written reason
               (section 5)
   no-build    The copy did not build. The row leaves the table
   gone        The old text is no longer in the file. The row leaves the
               table
   timeout     No result within MUTANT_TIMEOUT seconds of wall-clock time
               (600 by default). This is not a kill
   ==========  ============================================================

A survivor must get a new test that kills it, or be proved equivalent with
eqy or mcy. At most two survivors may be waived, each with its reason. make
mutants accepts an equivalent or waived row surviving.

3.2 Proofs
----------

make mutant-prove-ID applies one row to a gate copy of rtl/, keeps an
unchanged gold copy beside it in OBJ/mutants/ID-eqy-BUILD, and runs eqy with
dv/mutants/eqy/UNIT.eqy. The proof uses the parameters of one build of
dv/builds.mk (z64 by default, layout for qld_cnu, set by MUTANT_PROOF_BUILD).
MUTANT_RECORD=1 writes equivalent into the status column when the proof
passes. Section 5.1 describes the proofs.

3.3 Continuous Integration
--------------------------

make mutants-ci runs every killed row of the units in MUTANT_UNITS against its
test and proves every equivalent row again, so a weakened test or an RTL
change that breaks an equivalence fails the target. Waived rows are not run.
The targets are independent and can run in parallel with make -j.
make mutants-ci is not yet called by .ci/run. The rows were run against the
RTL before the fair-share scheduler was added, and they must be run again on
the current RTL before the units' shares join CI.

4. Results
==========

Every row of the first draw was run against the RTL of commit e865692, whose
rtl/ folder is the same as at the draw. Twenty rows were killed, nine
survivors were proved equivalent and one is waived, so no row survives
without a resolution. Table 3 lists the rows, the result and the check that
failed for each killed row.

.. table:: Table 3. Mutant results

   ===  =================  ========  ===================  ==============  ==========  ==========================================
   ID   Line               Kind      Operator             Test            Result      Seen as
   ===  =================  ========  ===================  ==============  ==========  ==========================================
   m01  qld_intake.sv:279  control   drop-negation        top-regs        killed      APB access without pready
   m02  qld_intake.sv:345  control   and-or               top-regs        killed      APB access without pready
   m03  qld_cnu.sv:490     control   and-or               unit-cnu        killed      Restore completion timing in the bench
   m04  qld_sched.sv:381   control   eq-ne                top-z64-random  killed      Cycle watchdog
   m05  qld_intake.sv:145  control   invert-condition     top-regs        killed      PSLVERR on a mapped register
   m06  qld_sched.sv:183   control   and-or               top-z64-random  killed      Status record against the model
   m07  qld_intake.sv:337  control   invert-condition     top-regs        killed      APB access without pready
   m08  qld_sched.sv:738   control   drop-reset           top-z64-reset   killed      Assertion a_cap_flag
   m09  qld_seq.sv:99      control   swap-ternary         top-z64-random  killed      Assertion a_row_order
   m10  qld_intake.sv:346  control   flip-constant        top-regs        killed      APB access without pready
   m11  qld_sched.sv:267   control   and-or               top-z64-random  killed      Assertion a_pop_valid
   m12  qld_intake.sv:141  control   eq-ne                top-regs        killed      PSLVERR on a mapped register
   m13  qld_sched.sv:171   control   flip-constant        top-z64-random  killed      Status record against the model
   m14  qld_out.sv:128     control   flip-constant        top-z64-reset   equivalent
   m15  qld_intake.sv:282  control   and-or               top-regs        killed      Wait state on a register write
   m16  qld_out.sv:212     datapath  drop-reset           top-z64-reset   equivalent
   m17  qld_intake.sv:379  datapath  drop-reset           top-z64-reset   killed      PSLVERR on a code table write after reset
   m18  qld_out.sv:96      datapath  and-or               top-z64-random  killed      Assertion a_sending_done
   m19  qld_sched.sv:269   datapath  swap-ternary         top-z64-random  killed      Assertion a_admit_free
   m20  qld_out.sv:314     datapath  drop-reset           top-z64-reset   equivalent
   m21  qld_ctxmem.sv:255  datapath  flip-constant        top-z64-reset   equivalent
   m22  qld_out.sv:276     datapath  flip-constant        top-z64-reset   equivalent
   m23  qld_llrmap.sv:93   datapath  drop-reset           top-z64-reset   killed      Assertion a_buf_pointers
   m24  qld_sched.sv:666   datapath  eq-ne                top-z64-random  waived
   m25  qld_sched.sv:318   datapath  flip-constant        top-z64-random  equivalent
   m26  qld_out.sv:211     datapath  drop-reset           top-z64-reset   equivalent
   m27  qld_vnu.sv:200     datapath  flip-constant        unit-vnu        killed      Flip count against the unit model
   m28  qld_sched.sv:694   datapath  flip-constant        top-z64-random  equivalent
   m29  qld_cnu.sv:396     datapath  drop-reset           unit-cnu        equivalent
   m30  qld_seq.sv:173     datapath  flip-constant        top-z64-random  killed      Assertion a_split_pair
   ===  =================  ========  ===================  ==============  ==========  ==========================================

The thirty rows ran two at a time in 27 minutes on a shared machine. A row
takes 47 to 180 seconds, nearly all of it building the test's executable in
the copy. Each test itself runs for a few seconds at most.

5. Survivors
============

5.1 Proofs
----------

Ten rows survived their tests. Each changes only a reset value or a default
that the rest of the top level never observes, so no test at the ports can
kill it. Nine were proved equivalent with eqy. The proof compares the unit and
its mutant inside a small environment (dv/mutants/eqy/UNIT_env.sv) that holds
the unit in reset in the first step, leaves every input free afterwards (a
later reset included), and states only what the neighbouring units guarantee.
Asynchronous resets are modelled by async2sync.

For qld_out, qld_ctxmem and qld_sched only the ports of the environment are
matched, so the whole unit is compared as one machine. For qld_cnu the banks
are matched register by register and the flip delay line, the pass totals and
their metadata are compared as one machine. Every partition was proved without
a depth bound, by property-directed reachability (abc pdr) or by SAT temporal
induction of depth 5 for the structurally matched cnu partitions. Table 4
lists what each environment states.

.. table:: Table 4. Proof environments

   ==========  ===============================================================================
   Unit        Environment
   ==========  ===============================================================================
   qld_out     The context table is FREE in the first cycle after reset, because qld_sched
               resets it and drives it from registers. hd_rd_tag and hd_rd_addr are compared
               only with hd_rd_valid, release_ctx only with release_valid, and the stream
               payload only with m_axis_tvalid_o, because that is all their readers sample
   qld_ctxmem  The save read data is compared only in the cycle after a save read request,
               because qld_cnu samples the ORed data of every context only then
               (restore_fill_q, reset to 0). The RAMs are black boxes whose inputs are proved
               equal. merge_word and hd_addr are not match points, because their partitions
               lose input bits in the flattened netlist and fail even for the unit against
               itself
   qld_sched   The syndrome weight of a context is compared only while it is DONE, because
               qld_out reads it only to build the status record of a DONE context
   qld_cnu     acc_meta_i carries no slot in the first cycle after reset, because it comes
               from the forward metadata registers of qld_perm, which reset to zero
   ==========  ===============================================================================

Table 5 gives each proved row, what its fault does and the builds at which it
was proved.

.. table:: Table 5. Rows proved equivalent

   ===  ==========================================================================  ===================
   ID   Effect of the fault                                                         Builds proved
   ===  ==========================================================================  ===================
   m14  eligible_q is all ones for one cycle after reset, but the pick also          z64, default
        needs a DONE context, and none exists then
   m16  col_q keeps its value through reset, but it is loaded before the first       z64, default
        hard-decision read
   m20  out_user_q keeps its value through reset, but it is seen only with a         z64, default
        valid beat, and every beat loads it first
   m21  save_rd_q is 1 for one cycle after reset, so one cycle of save read data     z64, default
        is not zeroed, but no restore reads it then
   m22  iss_status_q is 1 for one cycle after reset, but iss_valid_q is 0 then       z64, default
   m25  The admission tag defaults to all ones instead of zero, but the context      z64, z64c3
        index of an admission always names a context, so the default is always
        overwritten
   m26  beats_q keeps its value through reset, but it is loaded before any data      z64, default
        beat is counted
   m28  An admitted job starts with syndrome weight all ones instead of zero, but    z64
        every job reaches DONE through a pass result, which overwrites it
   m29  The flip delay line keeps its value through reset, but no pass total can     layout
        be taken until every stage has been refilled
   ===  ==========================================================================  ===================

A proof of m28 at the default build (four contexts, sixteen queues) did not
finish within 30 minutes and was stopped, so the qld_sched proofs stand at two
contexts, and at three as well for m25, whose fault depends on the number of
contexts. Each proof takes one to four minutes at z64 and about seven for
qld_cnu at the layout build.

Each environment was checked against a fault that changes behaviour: m06 and
m18, which their tests kill, fail the qld_sched and qld_out proofs, a
save_rd_q that ignores the write conflict fails the qld_ctxmem proof, and the
qld_cnu proof of m29 fails once its environment lets a slot arrive in the first
cycle after reset.

5.2 Waiver
----------

Row m24 is waived. Its fault inverts the tag compare for a stage held in bank
S when the scheduler decides whether a DONE context may become FREE. A DONE
context whose status has been sent then stays allocated while S holds the
state of a different context, until that context runs again, and a context
whose own state S holds is still kept by the cancel terms and the other
ownership checks (a_free_clean passes in every run). No job is lost, changed or
duplicated, and the specification sets no cycle bound on the return of a
context to FREE. The only visible effect is timing (top-random finishes in
87,766 instead of 87,777 cycles), which a fixed-seed functional test cannot
judge against the specification. The latency-class target of the requirements
is the one measure that could see it, once a test enforces that target.

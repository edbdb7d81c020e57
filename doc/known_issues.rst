Known issues
============

This is the one list of what does not work yet, what misses its target and what is not built.
Each line has a reason. The test runner reads the rows of kind "failing test" and reports those
tests as known failures without failing the run.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Item
     - Kind
     - Reason
   * - adaptation engine
     - not built
     - Time and gain alignment, the Farrow filter, the main-lobe observation model, the quality
       monitor, the normal-equation accumulator, the binary32 solver, the LUT compiler and the
       adaptation control are not written. The beam store's adaptation port and the capture
       engine's queue are tied off in ``lbg_top``. The closed-loop NMSE and ACLR targets and the
       solver accuracy target are therefore not measured.
   * - formal, coverage and mutants
     - not run
     - The SymbiYosys proofs, the coverage target and the mutant table join once the adaptation
       engine runs at the top level. The switcher's invariants already exist as one-expression
       assertions in ``dv/chk/lbg_beam_formal.sv``, checked in simulation only.
   * - layout
     - not run
     - Only ``lbg_regs`` and ``lbg_gmp_branch`` have been routed (``make pnr-<unit>``). The
       other units of ``PNR_UNITS`` have not been laid out, and neither build has been laid out
       whole, because both are far past the size the flow routes in reasonable time. The netlist
       top-level test and the netlist run from unknown state, which would also confirm the
       synthesis frontend's instance caching, have not been run.
   * - CPG area
     - weakness
     - A CPG of the large build synthesizes to about 17,100 cells, so the 64 CPGs hold 1.09 of the
       2.74 million cells of the large build.
   * - reciprocal seed table
     - weakness
     - The 512-entry reciprocal-square-root seed table costs about 7,300 generic cells per
       ``lbg_recip`` instance, one per CFR stage. A smaller table with a linear seed would cut it.
   * - unit testbench independence
     - weakness
     - The beam store and capture unit testbenches were written together with their RTL, so their
       models are not independent. Both units are also checked at the top level against the
       reference model.
   * - reset inside an APB transfer
     - not tested
     - The testbench applies reset between script operations only.

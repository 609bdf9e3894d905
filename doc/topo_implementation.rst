zvj_topo implementation notes
=============================

We synthesize zvj_topo at its default size (12 jets, 8 e/gamma, 8 tau,
8 algorithms, 35 pair engines) for ASAP7 and time it at 440 MHz (2,272 ps)
at the slow corner, data pins only, with the flow, configuration and SDC of
zvj (implementation notes of zvj, sections "Flow" and "Constraints"). None
of these runs is part of CI.

Synthesis
---------

``make topo-synth`` runs ``syn/synth.sh`` on the top ``zvj_topo`` with the
file list ``rtl/zvj_topo.f``. It ran on revision 8fa288b in 15 minutes and
2.1 GB on two cores, beside the mutant runs.

.. csv-table::
   :header: unit, cells, worst setup slack (ps), worst path

   zvj_topo_rx, "5,381", "+1,729", ``i_gt_first`` into its input register
   zvj_topo_regs, "16,448", "+1,387", registered address into the algorithm word pick
   zvj_topo_qual, "26,425", "+1,549", object list into a leg flag
   zvj_topo_sched, "11,169", "+1,778", schedule phase into an operand feed
   zvj_topo_check, "59,523", "+1,540", pair result into the first OR level
   zvj_topo_out, 181, "+1,775", frame position into the header queue
   35 pair engines and glue, "179,240", +952, mantissa of the ET product into the product of stage 6
   whole block, "298,367", +952,

The worst path has 25 logic levels and lies in the 16 x 8 partial product
of stage 6 of a pair engine, as the design notes expect (section "Pair
engine"). The timing check for loops, unclocked and unconstrained endpoints
(``sta_check_setup.rpt``) was empty, the synthesis check found no problem
and no latch was mapped.

The ten kept instances with the most cells of their own level in the same
run:

.. csv-table::
   :header: instance, cells

   u_check, "59,523"
   u_qual, "26,425"
   u_regs, "14,232"
   u_sched, "11,169"
   u_rx, "5,381"
   g_engine[14].u_pair, "5,161"
   g_engine[10].u_pair, "5,145"
   g_engine[11].u_pair, "5,145"
   g_engine[13].u_pair, "5,145"
   g_engine[17].u_pair, "5,143"

The regs line of the unit table also holds its read multiplexer
(zvj_topo_regs_read, 2,216 cells).

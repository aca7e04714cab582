Known issues
============

This list holds every test that fails, every target that is missed, every check that was not run and every weakness found so far, each with its reason. No top-level case is listed as failing in ``dv/tests/known_failures.txt`` at present.

Missed targets and checks not run
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and best figure
   * - Timing after placement
     - ``make synth`` meets 480 MHz at the slow corner with the PDK's macro libraries, with a worst slack of +111.8 ps before placement and wires. Timing after placement, clock tree and routing has been seen only for the units that were laid out (below), so the block as a whole is not signed off.
   * - Layout (``make pnr``)
     - Only ``apv_regs`` is laid out to the end: routed, no DRC violation, no negative setup or hold slack at either corner. ``apv_detect`` (75,653 cells) is split, and its threshold stage missed after two attempts: the first stopped at pin placement because its 5,377 port bits did not fit the die edge, and the second, at 25% utilization, was stopped in detailed routing when the machine ran short of memory. Its best figure, after global routing, is -3.5 ps of setup slack at the slow corner on 4 output ports driven by one flop. The other units, the rest of ``apv_detect`` and the top were not run, and those runs used the design before the storage was mapped to 71 macros. ``apv_search`` (137,126 cells) needs a split at its lanes that is not set up.

Behaviour to be aware of
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Counts lost after a very long host stall
     - The stored counts and detection drops that a skipped linking reports are kept for the last 32 closed frames. If the host holds the record stream until linking falls further behind, the batches of the frames whose counts were lost report zeros with the counts-lost bit set, ``STAT_ACCT_LOST`` counts them and the accounting-lost interrupt is raised. The accounting rule does not hold for those frames.
   * - Claim rate
     - ``apv_assign`` accepts one claim every second cycle, and an eviction takes one more slot, because every claim needs a read and a write on each one-port macro (claim table and round state), which have no write mask. The linking time figures include this.
   * - One-point key
     - The architecture ranks the candidates of a one-point track by their distance from its position. The design ranks them by the miss of their straight continuation in frame k+2, because the distance key gave 97.8% correct links in the reference model on the 10-pixel vortex, below the 99% target, and the miss key gives 99.6% (Arua-PTV processing, Linking).

Timing-dependent outcomes
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Peak FIFO drops
     - The reference model assumes no FIFO drop, so a case that drops peaks at the FIFO (``peak_fifo_full``) is checked by its accounting only.
   * - Late, skipped and cut linkings
     - The reference model has no late path. The cases ``host_stall_deadline``, ``host_stall_late``, ``host_stall_cut_walk``, ``host_stall_counts_lost``, ``late_start_recovery``, ``reset_mid_linking`` and ``reset_mid_output_backpressure`` are checked by accounting, order and flags, not record by record. Their stalls are tuned in cycles, so a much faster or slower linking could make a case miss its purpose. Each of them except ``reset_mid_output_backpressure`` lists the records it must produce (a late batch, a late END record, counts lost), so such a drift fails the case.
   * - Ignored narrow start of frame
     - A narrower frame that follows with too little blanking is ignored by the RTL. The model does not predict it, so ``narrow_frame_ignored`` is checked by accounting and a batch count worked out by hand.
   * - Cut walk and given-up linking
     - When a reopened frame-(k+1) slot cuts the update pass before it reports any particle, the records look the same as those of a linking given up before its update pass, and the testbench accepts either. The tracks unit testbench does not reach a linking given up before its update pass; that path was checked by reading the RTL.

Weaknesses found
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Link correctness method
     - The measurement first judged links against the scene's ground truth alone, which leaves out particles centred just outside the frame that still light its border rows. The scorer was then changed to rebuild those particles from the case file. Both figures are reported in ``doc/results.rst``, and the change was made after the first result was seen.
   * - Coverage of function returns
     - Verilator 5.052 does not count lines that end in ``return`` inside a function, so some correction functions of ``apv_regs`` and the position clamp of ``apv_fit`` show as missed lines (84.1% of the lines of ``apv_regs``).
   * - Mutant table order
     - The first mutant table was drawn and frozen before any run but committed after the first runs. It was committed unchanged.
   * - Search area
     - Each search lane keeps 12 jobs in flight, each with a sorted list of up to 8 candidates in flops, so ``apv_search`` holds about 22,000 flops, about twice the flops of the lanes before one-point tracks. Eight jobs per lane would save about 6,000 flops and take the first linking of a run to 327,422 cycles (``make measure-linktime`` on a copy), close to the limit. Keeping the lists in a register-file macro would need unsorted lists and was not tried.
   * - Gate-level simulation
     - ``make gls`` runs ``vortex_small`` and ``reset_mid_frame`` on the synthesized netlist in Verilator, and both pass against the model. Verilator can only take the netlist after Yosys has flattened every cell into gates, and the PDK's flop model, a UDP with timing checks, is replaced there by a plain rising-edge flop. That run is two-state and without delays. The reset from X is checked in Icarus with the PDK's own cell models, but with every input idle. The netlist simulated is that of ``make synth`` on the RTL as it stands. No routed netlist has been simulated.
   * - Register file collisions
     - A read and a write of the same word of an ``apv_ram_1r1w`` in one cycle is illegal and caught by an assertion, because the register-file macros do not state what such a read returns. The wrapper has no bypass.
   * - Count history flops
     - ``apv_tracks`` keeps a 32-entry history of frame counts (32 x 35 bits) in flops for skipped linkings. It is not in the architecture's register list.

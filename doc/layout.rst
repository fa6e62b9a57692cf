Layout
======

The block is laid out unit by unit in ASAP7, because the whole design, with its 32 link receivers and 32 readout inputs, is about 930,000 cells after synthesis. Every unit top goes through the same synthesis script as ``make synth``, then the stock OpenROAD-flow-scripts for ASAP7 from floorplan to final GDS with the router, under one configuration (``pnr/config.mk``) and one SDC (``syn/gt_top.sdc``). The SDC constrains every port of any top with ``all_inputs`` and ``all_outputs``, so a unit is timed at 384 MHz with the same separate minimum (50 ps) and maximum (30 percent of the period) port delays as the block. The exceptions are the minimum delay of the ``gt_l1b``, ``gt_evb`` and ``gt_tpg`` inputs that other units drive, which counts from a stated clock latency, the matching minimum delay of the outputs that drive them, the maximum delay of five ``gt_evb`` inputs that come through logic of another unit, and the maximum delay of the main-stream taps of ``gt_ldq`` and ``gt_csr`` (see `Port delays of the unit tops`_). The commands of each tool are in ``tools/tools.mk`` and ``tools/README.rst``.

What make pnr runs
------------------

``make pnr`` runs the units of ``PNR_UNITS`` one after the other (``make pnr PNR_UNITS="tcd srp"`` runs two), and ``make pnr-unit PNR_UNIT=tcd`` runs one. For each unit it does the following, in ``build/pnr/<unit>``:

#. Synthesis of ``gt_<unit>`` at the slow corner with 550 ps of the period held back for the layout, as in ``make synth``.
#. The stock flow with the synthesized netlist and the SDC in place of the flow's own synthesis, from floorplan through clock tree, global and detailed routing, fill and the final report, on four threads.
#. The equivalence check of the routed netlist (``6_final.v``) against the unit's RTL.
#. ``pnr/check.py``, which reads the flow's reports, the sign-off report that ``pnr/signoff.tcl`` writes after the final report, and the verdict of the equivalence check.

After the last unit, ``pnr/check.py`` prints one row per unit and fails if any unit failed. A unit passes only if all of the following hold:

* every net is routed, as the router reports after the final report;
* the router's last pass and its DRC report both count zero violations;
* the worst setup and hold slacks are not negative at the slow (WC) and the fast (BC) corner, timed with the parasitics extracted from the routed wires and a propagated clock;
* the latest minimum delay of an input is the launching latency that the SDC states for the unit (none for most units) plus 50 ps, which shows that the figure took effect, and that latency is no later than the earliest register clock of the layout at WC and at BC;
* the routed netlist is proved equal to the RTL.

A missing report, section or figure, a line that cannot be read and a check that did not end with a verdict all fail the unit. The worst path of each corner and check, and the earliest and latest register clock of each corner, are kept in ``reports/asap7/gt_<unit>/base/6_signoff.rpt`` of the flow folder.

Units
-----

Every unit type is synthesized alone, and the cell counts below are those of the run in the results table, or for ``gt_clu``, ``gt_ttx``, ``gt_l1b`` and ``gt_evb`` those of the run of the cluster finder units, for ``gt_cal`` and ``gt_met`` that of their own synthesis, and for ``gt_ldq`` and ``gt_csr`` that of the local-DAQ RTL. All fifteen fit the time and the memory of the machine, so all are laid out. ``gt_lrx`` and ``gt_rin`` have 32 identical instances in the block and are laid out once.

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - Unit
     - Cells after synthesis
     - Macros
     - Contents
   * - gt_tcd
     - 807
     -
     - timing, throttle and counters, the smallest control unit
   * - gt_cal
     - 1,025
     -
     - calibration sequencer, counters and compares only
   * - gt_lrx
     - 1,345
     -
     - trigger link receiver, one of 32
   * - gt_tet
     - 3,651
     -
     - adder tree of the total energy
   * - gt_ttx
     - 4,828
     -
     - output lanes with CRC-16
   * - gt_ldq
     - 9,052
     - 2
     - local-DAQ selection, admission, pair writer and reader, with the two buffer macros
   * - gt_met
     - 15,593
     -
     - transverse-energy sums, 16 multipliers shared over the crossing
   * - gt_rin
     - 6,579
     - 1
     - readout input with its derandomizer macro, one of 32
   * - gt_srp
     - 23,748
     -
     - halo ports and the 3 x 3 dilation
   * - gt_clu
     - 30,603
     -
     - cluster finder, seeds, 3 x 3 sums, isolation and compaction, all in flops
   * - gt_l1b
     - 36,036
     - 20
     - latency buffer with the candidate column and L1A FIFO, the unit with the most macros
   * - gt_csr
     - 141,359
     - 2
     - registers, counters and scrub, with the spy buffer macros
   * - gt_evb
     - 139,685
     - 8
     - event builder with its block FIFO macros
   * - gt_bxa
     - 169,314
     - 1
     - alignment rings with the histogram macro
   * - gt_tpg
     - 240,372
     -
     - the FIR engines, the largest unit

Configuration
-------------

``pnr/config.mk`` takes the top, the netlist and the SDC from the make line and sets the flow's variables. A unit differs from the defaults only where the table says so.

.. list-table::
   :header-rows: 1
   :widths: 28 26 46

   * - Variable
     - Value
     - Reason
   * - ``CORNER``, ``CORNERS``
     - WC, then WC and BC
     - the slow corner is the main one, and both corners are timed and repaired
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - RVT cells of the corner and the macros
     - the macros' Liberty has a single corner, which serves both
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the nine fakeram macros of the RAM wrapper
     - any unit top can be laid out from the one configuration
   * - ``MACRO_PLACE_HALO``
     - 2 2 (um)
     - keeps cells off the macros' pins
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the kit has no GDS for the macros, so they stay empty cells in the final GDS
   * - ``CORE_UTILIZATION``
     - 50, gt_rin 40, gt_evb 60, gt_tpg 35
     - see the notes below
   * - ``CORE_ASPECT_RATIO``
     - 1, gt_rin 1.6
     - the derandomizer macro is 84 um tall
   * - ``PLACE_DENSITY``
     - 0.60, gt_evb 0.65, gt_tpg 0.50
     - see the notes below
   * - ``CORE_MARGIN``
     - 2 um
     -
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps, gt_l1b 10 ps, gt_evb 60 ps
     - a path into the histogram macro of gt_bxa met hold at repair and missed it by 0.4 ps at BC after extraction. At 20 ps the repair of gt_l1b with the candidate column reached its buffer limit with input paths still short. A write-data path of gt_evb into a block FIFO macro lost 25.6 ps between repair and extraction, and with the timed blocks it missed by 20.2 ps at 40 ps, so gt_evb also takes the second repair after the clock tree with up to 40 percent of its cells as buffers
   * - ``PRE_FLOORPLAN_TCL``, ``PRE_GLOBAL_PLACE_TCL``
     - ``pnr/data_pins.tcl``
     - recovery and removal checks are off before placement, so only data pins are timed while reset nets are unbuffered (a unit's ``rst_n`` is a port and false-pathed anyway)
   * - ``POST_FINAL_REPORT_TCL``
     - ``pnr/signoff.tcl``
     - cell counts, routing state, area, the worst path per corner and check, the earliest and latest register clock per corner and the latest input delay

The power grid is the platform's own, with M1 and M2 rails, M5 and M6 straps, and a grid around each macro that joins its M4 pins to M5. The SDC is used as written. Its exceptions are the false path from ``rst_n``, whose reason is given in the SDC itself, and the port delays between units described in the next section.

``gt_rin`` does not fit a square core at 50 percent, because its macro is taller than the core's side, so it gets a tall core. ``gt_tpg`` at 50 percent left 15 percent of the die over the routing capacity in global routing, and the flow stopped. ``gt_evb`` got a smaller die while its inputs still had the block's port delays, to shorten the clock tree whose latency hold buffers had to cover on every input. It keeps it, because the layouts with the launching latency were made with it.

Port delays of the unit tops
----------------------------

In the block, most inputs of a unit are driven by registers of other units, and these see the clock only after the block's own tree. A unit top under the block's port delays gets such an input 50 ps after the ideal clock edge, while its own registers see the clock after the unit's tree, so every path from the input needs hold buffers for nearly the whole tree latency. In ``gt_l1b`` and ``gt_evb`` the trees are long enough that hold repair reached its buffer limit with paths still short.

For ``gt_l1b``, ``gt_evb`` and ``gt_tpg`` the SDC adds a stated launching latency to the minimum delay of every input that another unit drives in ``gt_top``, so the input changes no earlier than that latency plus 50 ps after the edge. A register that launches into the unit sits on the same tree in the block, so the figure must be no later than the earliest register clock, of a flop or of a macro, in the unit's own layout. The chip ports (``m_axis_tready`` of ``gt_evb``) and ``rst_n`` keep 50 ps, no maximum delay changes, and ``gt_top`` and the other eight units get exactly the constraints they had before. No output of the driving units reaches these inputs from a chip port through logic alone, which was checked on the RTL of ``gt_csr``, ``gt_rin``, ``gt_srp`` and ``gt_evb``, so every such input is launched by a register, in a few cases a register of another unit through logic of the sending unit. The 50 ps that follow the launching clock stand for the sending unit's clock-to-output time. ``make pnr`` checks the whole figure against the sending units' own layouts (see the end of this section).

.. list-table::
   :header-rows: 1
   :widths: 10 12 14 14 50

   * - Unit
     - Launching latency (ps)
     - Earliest register clock, WC (ps)
     - Earliest register clock, BC (ps)
     - Inputs driven by other units
   * - gt_l1b
     - 60
     - 124.3
     - 79.2
     - ``tcd_timing``, ``tcd_throttle``, ``csr_readout_cfg``, ``csr_inject``, ``tpg_l1b_prim``, ``tpg_l1b_valid``, ``tet_l1b_sums``, ``tet_l1b_valid``, ``srp_l1b_flags``, ``srp_l1b_valid``, ``evb_l1b_release`` and ``evb_l1b_desc_pop`` (1,715 bits)
   * - gt_evb
     - 110
     - 214.9
     - 134.9
     - ``tcd_timing``, ``csr_readout_cfg``, ``rin_evb_close``, ``rin_evb_close_valid``, ``rin_evb_meta``, ``rin_evb_rd_gnt``, ``rin_evb_rd_valid``, ``rin_evb_rd_data``, ``rin_evb_rd_double``, ``l1b_evb_desc`` and ``l1b_evb_desc_valid`` (7,195 bits)
   * - gt_tpg
     - 180
     - 373.2
     - 226.6
     - ``csr_tpg_cfg``, ``bxa_tpg_aligned`` and ``bxa_tpg_valid``, every input but the clock and ``rst_n``

The earliest register clocks are those of the run in the results table. In both units a macro's clock pin is the earliest at BC.

SDC port delays have no corner. The router times separate constraints per corner only as separate modes, each read with ``read_sdc -mode`` and tied to a corner by ``define_scene -mode``, while the flow defines its corners with ``define_corners`` in one mode and passes one SDC from step to step. In a trial in the router, ``read_sdc -mode`` on a new mode replaced the flow's mode and dropped its constraints, and a second ``define_scene BC`` added a scene beside the flow's own. One figure therefore serves both corners, and BC, where the tree is faster, bounds it. The figure is written as part of the minimum input delay, so the worst hold path from an input shows 110 ps of input delay in ``gt_l1b`` and 160 ps in ``gt_evb``, at both corners.

The clock tree step looks at the data paths, so the tree changes with the constraints even on the same netlist and placement. The earliest register clock of ``gt_evb`` at BC was 173 ps with the block's port delays and 129 ps with 140 ps stated, and that of ``gt_l1b`` was 84 ps and 76 ps with 80 ps stated. Each figure is therefore set below every earliest clock measured, and ``pnr/check.py`` compares it with the layout of each run. The flow gives the same layout for the same inputs. ``gt_l1b`` and ``gt_evb`` came out of the full run exactly as in their last trials, and ``gt_l1b`` had been laid out twice alike before.

After ``pnr/check.py``, ``make pnr`` runs ``pnr/ports.py``, which checks the launching latency from the sending side. For each input that has it, the script finds the driving unit output in ``gt_top`` and times that output in the sending unit's own routed layout with ``pnr/ports.tcl``, from the final netlist, the extracted parasitics and the propagated clock, as the sign-off report does. The earliest arrival at BC, counted from the ideal clock edge, must be no earlier than the minimum input delay of the receiving layout (the launching latency plus 50 ps, which is 200 ps into ``gt_l1b``, 160 ps into ``gt_evb`` and 230 ps into ``gt_tpg``). The latest arrival at WC must be no later than its maximum input delay of 781.2 ps. An input of these three units that another unit drives but that keeps the chip figures (the calibration crossing into ``gt_l1b`` and the slot broadcast into ``gt_evb``) is checked in the same way against 50 ps and 781.2 ps. Where the output is also reached from an input of its own unit, the delay through the unit is added to the arrival of the output that drives that input, timed in its own layout, and the sum is compared in the same way. Any bit of the driving output is paired with any bit of the path through, which can only widen the range. A path through two units, a sending unit that was not laid out in the same run and a missing report all fail the check. A unit layout leaves its outputs unloaded and its inputs without a transition time, and the wires between units are not counted. ``gt_rin`` is laid out once, with ``LINK_INDEX`` 0, for all 32 instances.

``gt_ldq`` and ``gt_csr`` state no launching latency, but the check also follows the inputs that the table ``CHECKED_INPUTS`` of ``pnr/ports.py`` names: every input of ``gt_ldq`` that another unit drives (the main stream of ``gt_evb`` and the settings and write strobe of ``gt_csr``), and the taps of the main stream and the local-DAQ fill and pulses into ``gt_csr``. ``gt_ldq`` is small and its inputs from other units go straight into registers, so its hold repair covers its own tree and the senders keep their outputs as they are. The main stream leaves output registers of ``gt_evb`` late in its tree, and both taps therefore take a maximum delay of 35 percent of the period (911.4 ps) in place of 30, which the SDC explains. The chip ports of ``gt_ldq`` (the local-DAQ stream and ``m_axis_tready``, which it shares with ``gt_evb``) are checked against the block's port delays: an input must have been timed with 50 ps and 781.2 ps, and an output must arrive within the window that its output delays leave in the unit's own layout.

``make pnr-ports`` runs the check alone on the layouts of ``PNR_UNITS`` that are already in the build folder. ``PORTS_RECEIVERS`` names the units whose inputs are checked, or single inputs as ``unit.input``, and the other layouts then only time the outputs that drive them, so a unit laid out again can be checked against the latest layouts of its neighbours without a full run.

The check was added while a full ``make pnr`` run of all twelve units on commit 1068b77 was under way, so it was run on that run's layouts after the run had ended, with the command that ``make pnr`` now uses. Every unit passed ``pnr/check.py`` in that run. The check fails for 21 of the 28 connections, 18 of them on the early side and 4 on the late side (``rin_evb_meta`` on both). Margins are negative where the check fails. Where a path through the sending unit sets an arrival, the last column names the output that starts it and the corner.

.. list-table::
   :header-rows: 1
   :widths: 24 22 9 9 9 9 18

   * - Sending output
     - Receiving input
     - Earliest, BC (ps)
     - Margin (ps)
     - Latest, WC (ps)
     - Margin (ps)
     - Path through
   * - ``gt_clu.clu_cand``
     - ``gt_l1b.clu_l1b_cand``
     - 136.5
     - -63.5
     - 308.5
     - 472.7
     -
   * - ``gt_clu.clu_cand_valid``
     - ``gt_l1b.clu_l1b_valid``
     - 144.0
     - -56.0
     - 290.8
     - 490.4
     -
   * - ``gt_csr.csr_inject``
     - ``gt_l1b.csr_inject``
     - 242.2
     - 42.2
     - 637.8
     - 143.4
     -
   * - ``gt_csr.csr_readout_cfg``
     - ``gt_l1b.csr_readout_cfg``
     - 232.0
     - 32.0
     - 753.8
     - 27.4
     -
   * - ``gt_evb.evb_l1b_desc_pop``
     - ``gt_l1b.evb_l1b_desc_pop``
     - 308.2
     - 108.2
     - 613.5
     - 167.7
     -
   * - ``gt_evb.evb_release``
     - ``gt_l1b.evb_l1b_release``
     - 290.3
     - 90.3
     - 718.1
     - 63.1
     - ``gt_tcd.tcd_timing`` at BC and WC
   * - ``gt_srp.srp_l1b_flags``
     - ``gt_l1b.srp_l1b_flags``
     - 132.4
     - -67.6
     - 333.6
     - 447.6
     -
   * - ``gt_srp.srp_l1b_valid``
     - ``gt_l1b.srp_l1b_valid``
     - 139.4
     - -60.6
     - 285.3
     - 495.9
     -
   * - ``gt_tcd.tcd_throttle``
     - ``gt_l1b.tcd_throttle``
     - 90.8
     - -109.2
     - 212.5
     - 568.7
     -
   * - ``gt_tcd.tcd_timing``
     - ``gt_l1b.tcd_timing``
     - 90.6
     - -109.4
     - 288.2
     - 493.0
     -
   * - ``gt_tet.tet_sums``
     - ``gt_l1b.tet_l1b_sums``
     - 99.4
     - -100.6
     - 238.5
     - 542.7
     -
   * - ``gt_tet.tet_sums_valid``
     - ``gt_l1b.tet_l1b_valid``
     - 103.2
     - -96.8
     - 222.2
     - 559.0
     -
   * - ``gt_tpg.tpg_prim``
     - ``gt_l1b.tpg_l1b_prim``
     - 288.2
     - 88.2
     - 668.2
     - 113.0
     -
   * - ``gt_tpg.tpg_prim_valid``
     - ``gt_l1b.tpg_l1b_valid``
     - 296.7
     - 96.7
     - 551.6
     - 229.6
     -
   * - ``gt_csr.csr_readout_cfg``
     - ``gt_evb.csr_readout_cfg``
     - 232.0
     - 72.0
     - 753.8
     - 27.4
     -
   * - ``gt_l1b.l1b_evb_desc``
     - ``gt_evb.l1b_evb_desc``
     - 323.1
     - 163.1
     - 1176.5
     - -395.3
     - ``gt_tcd.tcd_timing`` at BC
   * - ``gt_l1b.l1b_evb_desc_valid``
     - ``gt_evb.l1b_evb_desc_valid``
     - 363.8
     - 203.8
     - 1125.2
     - -344.0
     - ``gt_tcd.tcd_timing`` at BC
   * - ``gt_rin.rin_evb_close``
     - ``gt_evb.rin_evb_close``
     - 134.6
     - -25.4
     - 310.1
     - 471.1
     -
   * - ``gt_rin.rin_evb_close_valid``
     - ``gt_evb.rin_evb_close_valid``
     - 123.5
     - -36.5
     - 366.8
     - 414.4
     - ``gt_tcd.tcd_timing`` at BC and WC
   * - ``gt_rin.rin_evb_meta``
     - ``gt_evb.rin_evb_meta``
     - 145.4
     - -14.6
     - 1019.2
     - -238.0
     - ``gt_evb.evb_rin_meta_slot`` at WC
   * - ``gt_rin.rin_evb_rd_data``
     - ``gt_evb.rin_evb_rd_data``
     - 128.8
     - -31.2
     - 290.9
     - 490.3
     -
   * - ``gt_rin.rin_evb_rd_double``
     - ``gt_evb.rin_evb_rd_double``
     - 138.5
     - -21.5
     - 298.1
     - 483.1
     -
   * - ``gt_rin.rin_evb_rd_gnt``
     - ``gt_evb.rin_evb_rd_gnt``
     - 240.3
     - 80.3
     - 971.5
     - -190.3
     - ``gt_evb.evb_rin_rd_req`` at WC
   * - ``gt_rin.rin_evb_rd_valid``
     - ``gt_evb.rin_evb_rd_valid``
     - 132.7
     - -27.3
     - 281.7
     - 499.5
     -
   * - ``gt_tcd.tcd_timing``
     - ``gt_evb.tcd_timing``
     - 90.6
     - -69.4
     - 288.2
     - 493.0
     -
   * - ``gt_bxa.bxa_tpg_aligned``
     - ``gt_tpg.bxa_tpg_aligned``
     - 213.5
     - -16.5
     - 556.3
     - 224.9
     -
   * - ``gt_bxa.bxa_tpg_valid``
     - ``gt_tpg.bxa_tpg_valid``
     - 222.1
     - -7.9
     - 425.5
     - 355.7
     -
   * - ``gt_csr.csr_tpg_cfg``
     - ``gt_tpg.csr_tpg_cfg``
     - 228.4
     - -1.6
     - 745.1
     - 36.1
     -

Every early miss is launched by a register of a unit whose own clock tree is shorter than that of the receiving unit. At BC the launching registers see the clock at 34 ps in ``gt_tcd``, 46 ps in ``gt_tet``, 74 to 76 ps in ``gt_rin``, 78 to 80 ps in ``gt_srp``, 82 to 87 ps in ``gt_clu``, 159 to 164 ps in ``gt_bxa`` and 166 ps in ``gt_csr``. The launching latency was bounded by the receiving unit's tree alone, and in layouts made unit by unit the sending unit has a tree of its own. A lower launching latency would move the hold buffers back into the receiving unit, whose repair in ``gt_l1b`` already reached its buffer limit at 60 ps. The misses can instead be closed in the sending units, with a minimum output delay of minus the launching latency minus 30 ps on the outputs concerned, given the 20 ps hold uncertainty (-180 ps into ``gt_l1b``, -140 ps into ``gt_evb`` and -210 ps into ``gt_tpg``). The sending unit's own hold repair then holds each output until the receiving SDC expects it to change. ``gt_tcd.tcd_timing`` reaches ``gt_l1b`` as well as ``gt_evb``, directly and through ``gt_rin``, so it would take the larger figure of -180 ps. A layout of the whole block with one clock tree would replace both figures.

The late misses come from logic after the launching register. ``l1b_evb_desc`` and ``l1b_evb_desc_valid`` leave ``gt_l1b`` through logic after a register that sees the clock at 541 ps at WC. ``rin_evb_meta`` and ``rin_evb_rd_gnt`` are combinational in ``gt_rin`` from ``evb_rin_meta_slot`` and ``evb_rin_rd_req``, so these paths leave ``gt_evb``, cross ``gt_rin`` and return within one cycle. Each unit meets its own port budget of 30 percent of the period, but the budgets do not add up along a path that crosses a unit. Every path of the ``gt_evb`` layout has at least 546.5 ps of setup slack at WC, more than the largest late miss (395.3 ps), so a maximum input delay equal to the measured arrival on these four inputs would still be met by the present layout. A register on these outputs would also close them, but it would add a cycle to the descriptor hand-off and to the derandomizer read, which the event builder would then have to expect.

Besides the block's port delays, the SDC has the exceptions below, each with its reason beside the figure. Figures are those of commit 49c9f12.

.. list-table::
   :header-rows: 1
   :widths: 20 30 14 36

   * - Exception
     - Ports
     - Figure (ps)
     - Reason
   * - false path
     - ``rst_n`` of every top
     -
     - asynchronous, and it enters only the reset synchronizer, whose output register is timed as a data path
   * - minimum input delay with a launching latency
     - inputs of ``gt_l1b``, ``gt_evb`` and ``gt_tpg`` that another unit drives
     - 160, 160 and 180
     - these inputs are launched by registers on the block's clock tree, so they change no earlier than the earliest register clock of the receiving layout
   * - negative minimum output delay
     - outputs of ``gt_tcd``, ``gt_tet``, ``gt_srp``, ``gt_clu``, ``gt_csr``, ``gt_rin`` and ``gt_bxa`` that drive those inputs
     - -180, -180, -180, -180, -210, -140 and -160
     - the sending unit's own tree is shorter than the launching latency that the receiver assumes, so its hold repair delays these outputs
   * - maximum input delay of 52 percent of the period
     - ``rin_evb_meta`` and ``rin_evb_rd_gnt`` of ``gt_evb``
     - 1354.1
     - both are answers of ``gt_rin`` to requests of ``gt_evb`` in the same cycle, so they come through logic of the sending unit. Their latest arrivals at WC were 1193.4 ps and 1172.8 ps in `Layout of the channel-timing RTL`_. The descriptor of ``gt_l1b`` and the close valid of ``gt_rin`` leave registers and have the normal budget since the layout of the calibration RTL

Results
-------

Each row is from one ``make pnr`` run of the whole unit list. Cells count every placed cell but fill, tap and decap cells, so they include the clock tree and the buffers of timing repair. Area and utilization are the router's, with macros included. Slacks are in ps. The time is the wall time of the flow alone on four threads, with the machine shared.

.. list-table::
   :header-rows: 1
   :widths: 8 8 6 8 8 7 7 7 7 5 6 6 11

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Routed
     - Minutes
     - Routed netlist
   * - gt_tcd
     - 1,059
     - 0
     - 144
     - 60
     - 569.4
     - 33.0
     - 788.2
     - 20.1
     - 0
     - yes
     - 1.3
     - equivalent
   * - gt_lrx
     - 1,625
     - 0
     - 239
     - 58
     - 1490.5
     - 38.7
     - 1653.5
     - 19.2
     - 0
     - yes
     - 1.0
     - equivalent
   * - gt_tet
     - 5,127
     - 0
     - 659
     - 63
     - 879.1
     - 45.0
     - 1341.3
     - 19.4
     - 0
     - yes
     - 1.2
     - equivalent
   * - gt_ttx
     - 6,297
     - 0
     - 776
     - 72
     - 1334.0
     - 35.7
     - 1620.4
     - 5.8
     - 0
     - yes
     - 1.2
     - equivalent
   * - gt_rin
     - 8,421
     - 1
     - 2,557
     - 43
     - 658.4
     - 65.2
     - 829.1
     - 20.1
     - 0
     - yes
     - 1.3
     - equivalent
   * - gt_srp
     - 36,235
     - 0
     - 4,578
     - 66
     - 819.1
     - 65.4
     - 1328.6
     - 19.5
     - 0
     - yes
     - 2.2
     - equivalent
   * - gt_l1b
     - 52,313
     - 15
     - 44,786
     - 53
     - 315.6
     - 59.7
     - 684.0
     - 3.7
     - 0
     - yes
     - 5.1
     - equivalent
   * - gt_csr
     - 130,618
     - 2
     - 21,315
     - 57
     - 905.3
     - 65.3
     - 1384.4
     - 19.2
     - 0
     - yes
     - 10.2
     - equivalent
   * - gt_evb
     - 226,114
     - 8
     - 51,243
     - 77
     - 581.8
     - 41.9
     - 796.9
     - 7.6
     - 0
     - yes
     - 10.5
     - equivalent
   * - gt_bxa
     - 247,589
     - 1
     - 35,101
     - 63
     - 287.8
     - 58.5
     - 668.3
     - 17.0
     - 0
     - yes
     - 11.0
     - equivalent
   * - gt_tpg
     - 329,117
     - 0
     - 44,302
     - 43
     - 621.9
     - 42.1
     - 1258.0
     - 15.8
     - 0
     - yes
     - 19.5
     - equivalent

The run was made on commit 58f9e6c, whose RTL is that of b0f367d, with ``gt_tpg`` first in ``PNR_UNITS``, on a machine shared with other jobs. The disk filled while it laid out ``gt_evb`` and ``gt_bxa``, whose reports were then missing, so these two were laid out again on the same commit with ``make pnr-unit``, and their rows are from those runs. All eleven units pass. An earlier run of the whole list on commit 54c64b5, before ``gt_tpg`` had a launching latency, gave the same figures for the other ten units and a WC setup miss of 62.4 ps in ``gt_tpg`` (see `Timing misses`_).

Layout was tried with other settings before these were chosen, with ``make pnr-unit PNR_UNIT=<unit> PNR_SETTINGS="..."``, and the launching latency was changed in the SDC between runs. The last six rows were made on the same RTL as the run above. The first of them for each unit is the configuration as it was before the launching latency, and its earliest register clock is where the figure started.

.. list-table::
   :header-rows: 1
   :widths: 10 24 12 54

   * - Unit
     - Utilization, density, hold margin
     - Launching latency
     - Result
   * - gt_rin
     - 50, 0.60, 0 ps
     - none
     - floorplan refused, the 84 um macro does not fit a 69 um core
   * - gt_l1b
     - 50, 0.60, 0 ps
     - none
     - routed, WC hold -277.1 ps, BC hold -168.6 ps, WC setup 27.1 ps
   * - gt_l1b
     - 70, 0.70, 0 ps
     - none
     - routed, WC hold -360.8 ps, BC hold -196.0 ps
   * - gt_evb
     - 50, 0.60, 0 ps
     - none
     - routed, WC hold -26.3 ps, BC hold -35.4 ps
   * - gt_evb
     - 65, 0.70, 0 ps
     - none
     - routed, WC hold 18.1 ps, BC hold -13.0 ps into a block FIFO macro
   * - gt_bxa
     - 50, 0.60, 0 ps
     - none
     - routed, BC hold -0.4 ps into the histogram macro
   * - gt_bxa
     - 50, 0.60, 20 ps
     - none
     - passes, same figures as the table above
   * - gt_tpg
     - 50, 0.60, 20 ps
     - none
     - global routing stopped on congestion after 28 minutes
   * - gt_tpg
     - 35, 0.50, 20 ps
     - none
     - passes, same figures as the table above
   * - gt_l1b
     - 50, 0.60, 20 ps
     - none
     - routed, WC hold -134.7 ps, BC hold -85.1 ps, hold repair at its buffer limit; earliest register clock 137.4 ps at WC and 83.5 ps at BC
   * - gt_l1b
     - 50, 0.60, 20 ps
     - 80 ps
     - routed, WC hold 61.2 ps, BC hold 15.8 ps, but the earliest register clock at BC came out at 75.5 ps, under the figure
   * - gt_l1b
     - 50, 0.60, 20 ps
     - 60 ps
     - passes, same figures as the table above, twice
   * - gt_evb
     - 65, 0.70, 20 ps
     - none
     - routed, WC hold 21.8 ps, BC hold -20.5 ps into a block FIFO macro, hold repair at its buffer limit; earliest register clock 307.0 ps at WC and 172.9 ps at BC
   * - gt_evb
     - 65, 0.70, 20 ps
     - 140 ps
     - routed, WC hold 60.6 ps, BC hold 13.9 ps, but the earliest register clock at BC came out at 128.8 ps, under the figure
   * - gt_evb
     - 65, 0.70, 20 ps
     - 110 ps
     - passes, same figures as the table above
   * - gt_tpg
     - 35, 0.50, 20 ps
     - none
     - routed, WC setup -62.4 ps from input ``bxa_tpg_valid`` through 42 hold buffers, hold repair at its buffer limit; earliest register clock 371.3 ps at WC and 225.9 ps at BC
   * - gt_tpg
     - 35, 0.50, 20 ps
     - 180 ps
     - passes, same figures as the table above

Cluster finder units
--------------------

The cluster finder adds ``gt_clu`` and changes three units that are laid out. ``gt_ttx`` gets lane 2, ``gt_l1b`` the candidate column in four more fakeram7_256x256 and an L1A FIFO of four fakeram7_64x256, and ``gt_evb`` the candidate block of its output handler. These four units were laid out on the cluster finder RTL in one run of ``make pnr PNR_UNITS="clu ttx l1b evb"``, with the RTL, configuration and SDC of commit 0a6b4c1 (later commits change only the constraints of ``gt_tpg``). The other units were not laid out again on this RTL, although ``gt_csr`` also changes with the feature, by the staged settings of the cluster finder. The columns are those of the results table above.

.. list-table::
   :header-rows: 1
   :widths: 8 8 6 8 8 7 7 7 7 5 6 6 11

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Routed
     - Minutes
     - Routed netlist
   * - gt_ttx
     - 7,681
     - 0
     - 997
     - 69
     - 1322.7
     - 63.3
     - 1606.6
     - 19.3
     - 0
     - yes
     - 1.2
     - equivalent
   * - gt_clu
     - 39,130
     - 0
     - 5,077
     - 59
     - 689.0
     - 59.0
     - 1363.2
     - 18.3
     - 0
     - yes
     - 2.9
     - equivalent
   * - gt_l1b
     - 66,438
     - 20
     - 59,291
     - 53
     - 182.6
     - 56.8
     - 646.7
     - 16.1
     - 0
     - yes
     - 4.0
     - equivalent
   * - gt_evb
     - 213,731
     - 8
     - 49,865
     - 75
     - 546.5
     - 51.4
     - 773.1
     - 6.3
     - 0
     - yes
     - 11.5
     - equivalent

The run took 32 minutes on a machine shared with other jobs, and all four units pass. The worst BC hold of ``gt_evb`` is into the write data of a block FIFO macro, from ``u_core.g_builder[3].u_build.write_data_q[235]``, with 6.3 ps to spare.

The inputs ``clu_l1b_cand`` and ``clu_l1b_valid`` of ``gt_l1b`` are driven by registers of ``gt_clu``, so the SDC lists them with the other unit-driven inputs of ``gt_l1b`` and they get its launching latency. The candidate column makes the clock tree of ``gt_l1b`` longer, 344 to 616 ps at WC after the clock tree step, and its earliest register clock, the clock pin of a latency-buffer macro, later. With the 60 ps of the smaller layout, hold repair reached its buffer limit with the input paths short by up to 210.4 ps at WC. The stated figure was then 150 ps, under every earliest register clock measured at BC on this RTL (166.2 to 182.1 ps in three layouts). It is 110 ps since the layout of the resync lookup fix (see `Layout of the current RTL`_). The hold margin of ``gt_l1b`` was also lowered to 10 ps, because at 20 ps the repair still ran out of buffers. ``gt_clu`` and ``gt_ttx`` meet hold with the 50 ps of a chip port on every input, so the SDC states no launching latency for them, and ``gt_evb`` keeps its 110 ps.

.. list-table::
   :header-rows: 1
   :widths: 10 12 14 14 50

   * - Unit
     - Launching latency (ps)
     - Earliest register clock, WC (ps)
     - Earliest register clock, BC (ps)
     - Inputs driven by other units
   * - gt_ttx
     - none
     - 78.4
     - 48.1
     - ``bxa_capture``, ``tpg_ttx_prim``, ``tpg_ttx_valid``, ``tet_ttx_sums``, ``tet_ttx_valid``, ``clu_ttx_cand`` and ``clu_ttx_valid`` (643 bits)
   * - gt_clu
     - none
     - 135.1
     - 82.0
     - ``csr_clu_cfg``, ``tpg_clu_et``, ``tpg_clu_et_valid``, ``tpg_clu_prim`` and ``tpg_clu_prim_valid`` (952 bits)
   * - gt_l1b
     - 150
     - 265.0
     - 166.2
     - those of the release, with ``clu_l1b_cand`` and ``clu_l1b_valid`` (1,877 bits)
   * - gt_evb
     - 110
     - 307.2
     - 185.4
     - those of the release (7,195 bits)

The earliest register clocks are those of the run above. Only ``gt_l1b`` was tried with other settings on this RTL. ``gt_clu``, ``gt_ttx`` and ``gt_evb`` passed in the first run of the four with the figures above, and ``gt_l1b`` came out of the final run exactly as in its last trial.

.. list-table::
   :header-rows: 1
   :widths: 10 24 12 54

   * - Unit
     - Utilization, density, hold margin
     - Launching latency
     - Result
   * - gt_l1b
     - 50, 0.60, 20 ps
     - 60 ps
     - routed, WC hold -210.4 ps, BC hold -109.6 ps, every failing path from an input port, hold repair at its buffer limit; earliest register clock 280.4 ps at WC and 182.1 ps at BC
   * - gt_l1b
     - 50, 0.60, 20 ps
     - 150 ps
     - routed, WC hold -4.6 ps and WC setup -25.3 ps, both from input ``srp_l1b_valid`` into ``u_lbuf.flag_code_q``, hold repair at its buffer limit; earliest register clock 269.4 ps at WC and 170.3 ps at BC
   * - gt_l1b
     - 50, 0.60, 10 ps
     - 150 ps
     - passes, same figures as the table above

The setup miss of the second trial is not a long path in the RTL. ``srp_l1b_valid`` is the enable of the 198 registers of ``u_lbuf.flag_code_q``, and the repair left 16 hold buffers and a chain of 51 buffers and inverters on its way to the last of them, which arrived 25.3 ps late.

Layout of the current RTL
-------------------------

All twelve units were laid out on the cluster finder RTL in one run of ``make pnr`` on commit 1068b77, on three threads (``PNR_CORES=3``) beside other jobs, in 87 minutes, and every unit passes ``pnr/check.py``. The columns are those of the results table above.

.. list-table::
   :header-rows: 1
   :widths: 8 8 6 8 8 7 7 7 7 5 6 6 11

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Routed
     - Minutes
     - Routed netlist
   * - gt_tcd
     - 1,059
     - 0
     - 144
     - 60
     - 569.4
     - 33.0
     - 788.2
     - 20.1
     - 0
     - yes
     - 0.7
     - equivalent
   * - gt_lrx
     - 1,625
     - 0
     - 239
     - 58
     - 1490.5
     - 38.7
     - 1653.5
     - 19.2
     - 0
     - yes
     - 0.8
     - equivalent
   * - gt_tet
     - 5,127
     - 0
     - 659
     - 63
     - 879.1
     - 45.0
     - 1341.3
     - 19.4
     - 0
     - yes
     - 1.5
     - equivalent
   * - gt_ttx
     - 7,681
     - 0
     - 997
     - 69
     - 1322.7
     - 63.3
     - 1606.6
     - 19.3
     - 0
     - yes
     - 2.7
     - equivalent
   * - gt_rin
     - 8,421
     - 1
     - 2,557
     - 43
     - 658.4
     - 65.2
     - 829.1
     - 20.1
     - 0
     - yes
     - 3.0
     - equivalent
   * - gt_srp
     - 36,235
     - 0
     - 4,578
     - 66
     - 819.1
     - 65.4
     - 1328.6
     - 19.5
     - 0
     - yes
     - 4.2
     - equivalent
   * - gt_clu
     - 39,130
     - 0
     - 5,077
     - 59
     - 689.0
     - 59.0
     - 1363.2
     - 18.3
     - 0
     - yes
     - 3.1
     - equivalent
   * - gt_l1b
     - 66,438
     - 20
     - 59,291
     - 53
     - 182.6
     - 56.8
     - 646.7
     - 16.1
     - 0
     - yes
     - 4.2
     - equivalent
   * - gt_csr
     - 130,240
     - 2
     - 21,364
     - 57
     - 776.7
     - 63.7
     - 1311.6
     - 18.9
     - 0
     - yes
     - 6.9
     - equivalent
   * - gt_evb
     - 213,731
     - 8
     - 49,865
     - 75
     - 546.5
     - 51.4
     - 773.1
     - 6.3
     - 0
     - yes
     - 9.1
     - equivalent
   * - gt_bxa
     - 247,589
     - 1
     - 35,101
     - 63
     - 287.8
     - 58.5
     - 668.3
     - 17.0
     - 0
     - yes
     - 19.3
     - equivalent
   * - gt_tpg
     - 329,117
     - 0
     - 44,302
     - 43
     - 621.9
     - 42.1
     - 1258.0
     - 15.8
     - 0
     - yes
     - 16.5
     - equivalent

The port check of the sending side then failed on these layouts for 21 of the 28 connections (table in `Port delays of the unit tops`_). The SDC was changed in two ways. The outputs that feed an input with a launching latency get a minimum output delay of minus that latency minus 30 ps in their own unit (the hold uncertainty of 20 ps is added by the check), so that the sending unit's hold repair holds them. Five inputs of ``gt_evb`` that come through logic of another unit (``l1b_evb_desc``, ``l1b_evb_desc_valid``, ``rin_evb_meta``, ``rin_evb_rd_gnt`` and ``rin_evb_close_valid``) get a maximum delay of 52 percent of the period, above their latest arrival. ``gt_tcd`` needed more hold buffers for its held outputs than the repair allows by default (20 percent of the cells), so a hook after the clock tree (``pnr/hold_buffers.tcl``) repairs hold once more with the allowance that ``pnr/config.mk`` sets for that unit alone.

The units concerned were then laid out again, one at a time with ``make pnr-unit``: ``gt_tet``, ``gt_srp``, ``gt_clu``, ``gt_rin``, ``gt_csr`` and ``gt_bxa`` with the SDC of commit 0540779, ``gt_tcd`` and ``gt_evb`` with that of commit cec119f, and ``gt_l1b`` on commit 19fad3c, whose RTL has the fix of the resync lookup in ``gt_l1b_events`` and whose SDC takes the launching latency of ``gt_l1b`` down to 110 ps, because the first layout of the fixed RTL had its earliest register clock at 129.3 ps at BC, under the 150 ps then stated. The SDC sections of these units were the same when this set was laid out, except that of ``gt_bxa`` (see `Timing misses`_). The RTL of every other unit is that of commit 1068b77, because the later commits of ``rtl/`` change only comments and formatting outside ``gt_l1b_events``. ``gt_lrx``, ``gt_ttx`` and ``gt_tpg`` keep their rows of the run above.

.. list-table::
   :header-rows: 1
   :widths: 8 8 6 8 8 7 7 7 7 5 6 6 11

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Routed
     - Minutes
     - Routed netlist
   * - gt_tcd
     - 1,623
     - 0
     - 197
     - 82
     - 548.5
     - 29.2
     - 778.7
     - 17.5
     - 0
     - yes
     - 1.0
     - equivalent
   * - gt_tet
     - 6,137
     - 0
     - 765
     - 73
     - 869.8
     - 39.7
     - 1339.4
     - 18.2
     - 0
     - yes
     - 2.9
     - equivalent
   * - gt_rin
     - 8,904
     - 1
     - 2,602
     - 44
     - 562.1
     - 52.1
     - 779.8
     - 9.0
     - 0
     - yes
     - 1.3
     - equivalent
   * - gt_srp
     - 37,553
     - 0
     - 4,691
     - 67
     - 817.3
     - 65.8
     - 1327.8
     - 7.2
     - 0
     - yes
     - 1.8
     - equivalent
   * - gt_clu
     - 40,030
     - 0
     - 5,150
     - 60
     - 682.9
     - 59.0
     - 1370.2
     - 14.0
     - 0
     - yes
     - 2.5
     - equivalent
   * - gt_l1b
     - 61,109
     - 20
     - 58,892
     - 52
     - 389.4
     - 32.4
     - 717.2
     - 13.5
     - 0
     - yes
     - 6.4
     - equivalent
   * - gt_csr
     - 129,967
     - 2
     - 21,336
     - 57
     - 766.3
     - 62.9
     - 1307.8
     - 3.9
     - 0
     - yes
     - 5.5
     - equivalent
   * - gt_evb
     - 225,791
     - 8
     - 51,043
     - 77
     - 295.1
     - 29.4
     - 671.7
     - 6.4
     - 0
     - yes
     - 13.5
     - equivalent
   * - gt_bxa
     - 247,631
     - 1
     - 35,103
     - 63
     - 287.6
     - 59.0
     - 668.4
     - -12.8
     - 0
     - yes
     - 8.1
     - equivalent

Every unit of this set passes ``pnr/check.py`` except ``gt_bxa``. The port check, run on the twelve layouts of the current set (``gt_bxa`` from its second attempt, see `Timing misses`_) with the command that ``make pnr`` uses, passes for 27 of the 28 connections. The one miss is ``evb_release`` into ``gt_l1b``, which leaves ``gt_evb`` through logic from ``tcd_timing`` and arrives 484.7 ps late at WC, because the held ``tcd_timing`` is later at WC than before. The worst setup slack in the ``gt_l1b`` layout is 389.4 ps, so the miss is not covered by the slack of the receiving unit.

.. list-table::
   :header-rows: 1
   :widths: 24 22 9 9 9 9 18

   * - Sending output
     - Receiving input
     - Earliest, BC (ps)
     - Margin (ps)
     - Latest, WC (ps)
     - Margin (ps)
     - Path through
   * - ``gt_csr.csr_readout_cfg``
     - ``gt_evb.csr_readout_cfg``
     - 233.9
     - 73.9
     - 735.8
     - 45.4
     -
   * - ``gt_l1b.l1b_evb_desc_valid``
     - ``gt_evb.l1b_evb_desc_valid``
     - 354.8
     - 194.8
     - 1036.6
     - 317.5
     - ``gt_tcd.tcd_timing`` at WC
   * - ``gt_l1b.l1b_evb_desc``
     - ``gt_evb.l1b_evb_desc``
     - 356.9
     - 196.9
     - 1144.6
     - 209.5
     - ``gt_tcd.tcd_timing`` at WC
   * - ``gt_rin.rin_evb_close_valid``
     - ``gt_evb.rin_evb_close_valid``
     - 235.2
     - 75.2
     - 1019.9
     - 334.2
     - ``gt_tcd.tcd_timing`` at WC
   * - ``gt_rin.rin_evb_close``
     - ``gt_evb.rin_evb_close``
     - 172.5
     - 12.5
     - 485.2
     - 296.0
     -
   * - ``gt_rin.rin_evb_meta``
     - ``gt_evb.rin_evb_meta``
     - 175.9
     - 15.9
     - 1193.4
     - 160.7
     - ``gt_evb.evb_rin_meta_slot`` at WC
   * - ``gt_rin.rin_evb_rd_data``
     - ``gt_evb.rin_evb_rd_data``
     - 169.0
     - 9.0
     - 475.2
     - 306.0
     -
   * - ``gt_rin.rin_evb_rd_double``
     - ``gt_evb.rin_evb_rd_double``
     - 213.1
     - 53.1
     - 456.1
     - 325.1
     -
   * - ``gt_rin.rin_evb_rd_gnt``
     - ``gt_evb.rin_evb_rd_gnt``
     - 268.4
     - 108.4
     - 1172.8
     - 181.3
     - ``gt_evb.evb_rin_rd_req`` at WC
   * - ``gt_rin.rin_evb_rd_valid``
     - ``gt_evb.rin_evb_rd_valid``
     - 216.4
     - 56.4
     - 471.0
     - 310.2
     -
   * - ``gt_tcd.tcd_timing``
     - ``gt_evb.tcd_timing``
     - 217.5
     - 57.5
     - 622.4
     - 158.8
     -
   * - ``gt_clu.clu_cand_valid``
     - ``gt_l1b.clu_l1b_valid``
     - 307.9
     - 147.9
     - 645.5
     - 135.7
     -
   * - ``gt_clu.clu_cand``
     - ``gt_l1b.clu_l1b_cand``
     - 214.0
     - 54.0
     - 692.5
     - 88.7
     -
   * - ``gt_csr.csr_inject``
     - ``gt_l1b.csr_inject``
     - 242.2
     - 82.2
     - 635.1
     - 146.1
     -
   * - ``gt_csr.csr_readout_cfg``
     - ``gt_l1b.csr_readout_cfg``
     - 233.9
     - 73.9
     - 735.8
     - 45.4
     -
   * - ``gt_evb.evb_l1b_desc_pop``
     - ``gt_l1b.evb_l1b_desc_pop``
     - 344.3
     - 184.3
     - 668.2
     - 113.0
     -
   * - ``gt_evb.evb_release``
     - ``gt_l1b.evb_l1b_release``
     - 291.2
     - 131.2
     - 1265.9
     - -484.7
     - ``gt_tcd.tcd_timing`` at WC
   * - ``gt_srp.srp_l1b_flags``
     - ``gt_l1b.srp_l1b_flags``
     - 207.2
     - 47.2
     - 617.1
     - 164.1
     -
   * - ``gt_srp.srp_l1b_valid``
     - ``gt_l1b.srp_l1b_valid``
     - 208.5
     - 48.5
     - 440.1
     - 341.1
     -
   * - ``gt_tcd.tcd_throttle``
     - ``gt_l1b.tcd_throttle``
     - 223.4
     - 63.4
     - 522.1
     - 259.1
     -
   * - ``gt_tcd.tcd_timing``
     - ``gt_l1b.tcd_timing``
     - 217.5
     - 57.5
     - 622.4
     - 158.8
     -
   * - ``gt_tet.tet_sums_valid``
     - ``gt_l1b.tet_l1b_valid``
     - 221.3
     - 61.3
     - 498.2
     - 283.0
     -
   * - ``gt_tet.tet_sums``
     - ``gt_l1b.tet_l1b_sums``
     - 219.1
     - 59.1
     - 530.3
     - 250.9
     -
   * - ``gt_tpg.tpg_prim_valid``
     - ``gt_l1b.tpg_l1b_valid``
     - 296.7
     - 136.7
     - 551.6
     - 229.6
     -
   * - ``gt_tpg.tpg_prim``
     - ``gt_l1b.tpg_l1b_prim``
     - 288.2
     - 128.2
     - 668.2
     - 113.0
     -
   * - ``gt_bxa.bxa_tpg_aligned``
     - ``gt_tpg.bxa_tpg_aligned``
     - 241.6
     - 11.6
     - 774.0
     - 7.2
     -
   * - ``gt_bxa.bxa_tpg_valid``
     - ``gt_tpg.bxa_tpg_valid``
     - 355.9
     - 125.9
     - 735.3
     - 45.9
     -
   * - ``gt_csr.csr_tpg_cfg``
     - ``gt_tpg.csr_tpg_cfg``
     - 237.0
     - 7.0
     - 729.5
     - 51.7
     -

Timing misses
-------------

In the run on commit 54c64b5, ``gt_tpg`` missed setup at WC by 62.4 ps, on the path from input ``bxa_tpg_valid`` to ``g_engine[7].u_engine.map_ring_q[43]``. The input arrives at 781 ps, 30 percent of the period, and that path ran through 42 hold buffers, which hold repair had put there for the short paths from the inputs into the same registers, because the unit's registers see the clock 371 to 461 ps after the edge at WC while its inputs had the block's 50 ps minimum delay. Every input of ``gt_tpg`` is driven by another unit, so it was given a launching latency of 180 ps, under its earliest register clock of 371.3 ps at WC and 225.9 ps at BC, and in the run above it meets setup with 621.9 ps to spare at WC.

No unit misses setup or hold in the run above. The hold misses of ``gt_l1b`` came from its input ports and closed with the launching latency. The miss of ``gt_evb`` into the write data of a block FIFO macro closed with it as well, with no change of the configuration. In the layout with the launching latency the tree brings the clock to the block FIFO macros before it reaches the builder registers (220.3 ps against 229.6 ps at BC on the worst such path), where it had come 16 ps after them, and the worst write-data path now has 14.0 ps of hold slack at BC. The macro placement that keeps the registers of ``gt_l1b`` together was not needed and was not tried.

``gt_bxa`` misses hold at BC at its held outputs in both attempts with the held outputs. In the first, held for the 230 ps that ``gt_tpg`` assumes, the outputs ``bxa_tpg_aligned`` end 12.8 ps short. They had met hold with margin at the repair after global routing and carry no hold buffer, because the routed clock tree brought their registers the clock about 33 ps earlier than the estimate at repair. The second attempt held them for 40 ps more, and the outputs ended 28.4 ps short of that, but at 241.6 ps, which is 11.6 ps after what ``gt_tpg`` assumes, so the port check passes on that layout. The launching latency of ``gt_tpg`` was then lowered to 130 ps, with which ``gt_bxa`` passes (see `Registered release and the alignment outputs`_). ``gt_bxa`` also reached the repair's buffer limit after the clock tree in both attempts.

The margins left are small. The worst BC hold of ``gt_l1b`` is 3.7 ps, into the write data of a latency-buffer macro, and that of ``gt_evb`` is 7.6 ps, between two builder registers. In both units hold repair still stopped at its buffer limit, after the clock tree and after global routing. The flow gives the same layout for the same inputs, but a change of the RTL or of the constraints of these units can bring a hold miss back.

Registered release and the alignment outputs
--------------------------------------------

Commits f502fbd and 1b2b2ed hold two timing fixes, which were first laid out on the RTL of commit bc6b33c with these two changes, with ``make pnr-unit``, two units at a time on two threads each (``PNR_CORES=2``), on a machine shared with other jobs. The release of ``gt_evb`` now leaves ``gt_evb_slots`` straight from its register. It had been gated by the resync strobe of ``tcd_timing``, which made it a path through ``gt_evb`` that reached ``gt_l1b`` 484.7 ps late. A release registered in the cycle before a resync is therefore seen in the resync cycle, and ``gt_l1b`` and every ``gt_rin`` give the resync priority in their slot rings. The launching latency of ``gt_tpg`` was lowered from 180 ps to 130 ps, and ``gt_bxa`` holds its outputs for that figure. The minimum delay of these inputs is then 180 ps, under the earliest arrival of the ``gt_bxa`` outputs without hold buffers (217.2 ps at BC in the first attempt at 180 ps), so the hold of these inputs is repaired in ``gt_tpg``. This split passed in its first attempt.

``gt_l1b``, ``gt_tcd`` and ``gt_rin``, whose RTL and constraints did not change, were laid out again so that the port check could time the connections of ``gt_evb``, and each came out exactly as in `Layout of the current RTL`_. The columns are those of the results table.

.. list-table::
   :header-rows: 1
   :widths: 8 8 6 8 8 7 7 7 7 5 6 6 11

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Routed
     - Minutes
     - Routed netlist
   * - gt_tcd
     - 1,623
     - 0
     - 197
     - 82
     - 548.5
     - 29.2
     - 778.7
     - 17.5
     - 0
     - yes
     - 0.5
     - equivalent
   * - gt_rin
     - 8,904
     - 1
     - 2,602
     - 44
     - 562.1
     - 52.1
     - 779.8
     - 9.0
     - 0
     - yes
     - 0.8
     - equivalent
   * - gt_l1b
     - 61,109
     - 20
     - 58,892
     - 52
     - 389.4
     - 32.4
     - 717.2
     - 13.5
     - 0
     - yes
     - 7.1
     - equivalent
   * - gt_evb
     - 228,020
     - 8
     - 51,248
     - 77
     - 500.1
     - 70.7
     - 902.2
     - 23.4
     - 0
     - yes
     - 8.8
     - equivalent
   * - gt_bxa
     - 247,340
     - 1
     - 35,092
     - 63
     - 286.7
     - 57.9
     - 667.1
     - 17.8
     - 0
     - yes
     - 19.4
     - equivalent
   * - gt_tpg
     - 338,312
     - 0
     - 45,426
     - 44
     - 561.9
     - 42.1
     - 1227.2
     - 14.7
     - 0
     - yes
     - 49.9
     - equivalent

Every unit of this set passes ``pnr/check.py``. The earliest register clock is 373.9 ps at WC and 227.1 ps at BC in ``gt_tpg``, 330.7 ps and 193.2 ps in ``gt_evb``, and 218.1 ps and 136.8 ps in ``gt_l1b``, all above the stated figures. ``gt_tpg`` took 9,195 more cells than in the layout at 180 ps, and its worst setup slack at WC, from ``bxa_tpg_valid`` into ``map_ring_q``, went from 621.9 ps to 561.9 ps. ``gt_bxa`` has 291 fewer cells than in its first attempt at 180 ps. Its worst hold is inside its histogram, and its earliest output path carries no hold buffer.

The first layout of ``gt_evb`` in this set, with the hold margin of 20 ps, had 208,744 cells, 532.3 ps of setup and 54.0 ps of hold slack at WC, and 917.0 ps of setup slack at BC, was routed without DRC violations in 10.6 minutes and proved equal to the RTL, but missed hold at BC by 5.6 ps, from ``u_core.g_builder[3].u_build.write_data_q[169]`` into the write data of a block FIFO macro. The repair after global routing had left every path with 20 ps of hold slack, and the path lost 25.6 ps once the routed wires were extracted. The hold margin of ``gt_evb`` is now 40 ps (see `Configuration`_). A trial with that margin on the make line and the layout with it in ``pnr/config.mk`` came out alike, and the row above is from the latter. Its WC setup slack is 500.1 ps. The hold repair after the clock tree stops at its buffer limit at either margin, and at 40 ps so does the repair after global routing.

The port check was run on these six layouts with the command that ``make pnr`` uses. It times 18 of the 28 connections, and all 18 pass. The other ten come from ``gt_clu``, ``gt_csr``, ``gt_srp`` and ``gt_tet``, which were not laid out, so the check itself fails for them. Their layouts and constraints are unchanged, and in `Layout of the current RTL`_ they pass. There ``csr_tpg_cfg`` arrives at 237.0 ps at BC, 57.0 ps after the 180 ps that ``gt_tpg`` now assumes.

.. list-table::
   :header-rows: 1
   :widths: 24 22 9 9 9 9 18

   * - Sending output
     - Receiving input
     - Earliest, BC (ps)
     - Margin (ps)
     - Latest, WC (ps)
     - Margin (ps)
     - Path through
   * - ``gt_bxa.bxa_tpg_aligned``
     - ``gt_tpg.bxa_tpg_aligned``
     - 219.1
     - 39.1
     - 581.3
     - 199.9
     -
   * - ``gt_bxa.bxa_tpg_valid``
     - ``gt_tpg.bxa_tpg_valid``
     - 254.0
     - 74.0
     - 493.4
     - 287.8
     -
   * - ``gt_evb.evb_l1b_desc_pop``
     - ``gt_l1b.evb_l1b_desc_pop``
     - 301.6
     - 141.6
     - 609.9
     - 171.3
     -
   * - ``gt_evb.evb_release``
     - ``gt_l1b.evb_l1b_release``
     - 270.6
     - 110.6
     - 528.8
     - 252.4
     -
   * - ``gt_tcd.tcd_throttle``
     - ``gt_l1b.tcd_throttle``
     - 223.4
     - 63.4
     - 522.1
     - 259.1
     -
   * - ``gt_tcd.tcd_timing``
     - ``gt_l1b.tcd_timing``
     - 217.5
     - 57.5
     - 622.4
     - 158.8
     -
   * - ``gt_tpg.tpg_prim``
     - ``gt_l1b.tpg_l1b_prim``
     - 288.8
     - 128.8
     - 659.6
     - 121.6
     -
   * - ``gt_tpg.tpg_prim_valid``
     - ``gt_l1b.tpg_l1b_valid``
     - 295.7
     - 135.7
     - 549.9
     - 231.3
     -
   * - ``gt_l1b.l1b_evb_desc``
     - ``gt_evb.l1b_evb_desc``
     - 356.9
     - 196.9
     - 1144.6
     - 209.5
     - ``gt_tcd.tcd_timing`` at WC
   * - ``gt_l1b.l1b_evb_desc_valid``
     - ``gt_evb.l1b_evb_desc_valid``
     - 354.8
     - 194.8
     - 1036.6
     - 317.5
     - ``gt_tcd.tcd_timing`` at WC
   * - ``gt_rin.rin_evb_close``
     - ``gt_evb.rin_evb_close``
     - 172.5
     - 12.5
     - 485.2
     - 296.0
     -
   * - ``gt_rin.rin_evb_close_valid``
     - ``gt_evb.rin_evb_close_valid``
     - 235.2
     - 75.2
     - 1019.9
     - 334.2
     - ``gt_tcd.tcd_timing`` at WC
   * - ``gt_rin.rin_evb_meta``
     - ``gt_evb.rin_evb_meta``
     - 175.9
     - 15.9
     - 1083.6
     - 270.5
     - ``gt_evb.evb_rin_meta_slot`` at WC
   * - ``gt_rin.rin_evb_rd_data``
     - ``gt_evb.rin_evb_rd_data``
     - 169.0
     - 9.0
     - 475.2
     - 306.0
     -
   * - ``gt_rin.rin_evb_rd_double``
     - ``gt_evb.rin_evb_rd_double``
     - 213.1
     - 53.1
     - 456.1
     - 325.1
     -
   * - ``gt_rin.rin_evb_rd_gnt``
     - ``gt_evb.rin_evb_rd_gnt``
     - 268.4
     - 108.4
     - 1088.7
     - 265.4
     - ``gt_evb.evb_rin_rd_req`` at WC
   * - ``gt_rin.rin_evb_rd_valid``
     - ``gt_evb.rin_evb_rd_valid``
     - 216.4
     - 56.4
     - 471.0
     - 310.2
     -
   * - ``gt_tcd.tcd_timing``
     - ``gt_evb.tcd_timing``
     - 217.5
     - 57.5
     - 622.4
     - 158.8
     -

Layout of the channel-timing RTL
--------------------------------

All twelve units were laid out on commit 1b2b2ed, which holds channel timing, the registered configuration outputs of ``gt_csr``, the registered slot release and the launching latency of 130 ps of ``gt_tpg``, in one run of ``make pnr`` on four threads (``PNR_CORES=4``) beside other jobs, in 54 minutes. Eleven units pass ``pnr/check.py``. ``gt_evb``, whose builders now hold three rows of words for the timing words, missed hold at BC by 20.2 ps into the write data of a block FIFO macro, from ``u_core.g_builder[2].u_build.write_data_q[93]``, with its repair at the buffer limit. In the second attempt (commit f73652c) the repair aims at 60 ps and a second repair after the clock tree may add buffers up to 40 percent of the cells, and ``gt_evb`` passes with 51.3 ps of hold at BC.

The port check on these layouts then failed for one connection: ``l1b_evb_desc`` reached ``gt_evb`` at 1397.1 ps at WC, 43.0 ps after the 52 percent of the period that ``gt_evb`` assumed, through ``gt_l1b`` from ``tcd_timing``. The maximum delay of the five through-unit inputs of ``gt_evb`` was raised to 56 percent (1458.2 ps, commit 49c9f12) and ``gt_evb`` was laid out again with ``make pnr-unit``, with the repair settings of the second attempt. With that layout every connection of the port check passes (the least margins are 7.0 ps early at BC on ``rin_evb_rd_data`` and 61.1 ps late at WC on ``l1b_evb_desc``), and all twelve units pass. The other eleven layouts are valid for the final commit, because the two later commits change only settings of ``gt_evb``. Every routed netlist was proved equal to its RTL.

.. list-table::
   :header-rows: 1
   :widths: 12 8 6 8 8 7 7 7 7 5 6 6 9

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Routed
     - Minutes
     - Routed netlist
   * - ``gt_tcd``
     - 1,623
     - 0
     - 197
     - 82
     - 548.5
     - 29.2
     - 778.7
     - 17.5
     - 0
     - yes
     - 0.9
     - equivalent
   * - ``gt_lrx``
     - 1,625
     - 0
     - 239
     - 58
     - 1490.5
     - 38.7
     - 1653.5
     - 19.2
     - 0
     - yes
     - 0.7
     - equivalent
   * - ``gt_tet``
     - 6,137
     - 0
     - 765
     - 73
     - 869.8
     - 39.7
     - 1339.4
     - 18.2
     - 0
     - yes
     - 1.1
     - equivalent
   * - ``gt_ttx``
     - 7,681
     - 0
     - 997
     - 69
     - 1322.7
     - 63.3
     - 1606.6
     - 19.3
     - 0
     - yes
     - 0.9
     - equivalent
   * - ``gt_rin``
     - 14,461
     - 1
     - 3,418
     - 44
     - 487.3
     - 66.5
     - 750.0
     - 7.0
     - 0
     - yes
     - 0.9
     - equivalent
   * - ``gt_srp``
     - 37,553
     - 0
     - 4,691
     - 67
     - 817.3
     - 65.8
     - 1327.8
     - 7.2
     - 0
     - yes
     - 1.3
     - equivalent
   * - ``gt_clu``
     - 40,030
     - 0
     - 5,150
     - 60
     - 682.9
     - 59.0
     - 1370.2
     - 14.0
     - 0
     - yes
     - 1.3
     - equivalent
   * - ``gt_l1b``
     - 66,763
     - 20
     - 59,401
     - 53
     - 185.7
     - 58.3
     - 601.4
     - 16.1
     - 0
     - yes
     - 2.0
     - equivalent
   * - ``gt_csr``
     - 157,398
     - 2
     - 25,389
     - 57
     - 931.7
     - 67.0
     - 1393.0
     - 3.8
     - 0
     - yes
     - 5.0
     - equivalent
   * - ``gt_evb``, first attempt
     - 245,811
     - 8
     - 53,104
     - 77
     - 504.9
     - 74.7
     - 884.6
     - -20.2
     - 0
     - yes
     - 12.2
     - equivalent
   * - ``gt_evb``, second attempt
     - 282,429
     - 8
     - 56,619
     - 83
     - 578.4
     - 105.3
     - 903.4
     - 51.3
     - 0
     - yes
     - 5.3
     - equivalent
   * - ``gt_evb``, 56 percent inputs
     - 288,159
     - 8
     - 57,043
     - 83
     - 460.9
     - 85.0
     - 824.4
     - 38.3
     - 0
     - yes
     - 6.0
     - equivalent
   * - ``gt_bxa``
     - 247,340
     - 1
     - 35,092
     - 63
     - 286.7
     - 57.9
     - 667.1
     - 17.8
     - 0
     - yes
     - 4.7
     - equivalent
   * - ``gt_tpg``
     - 338,312
     - 0
     - 45,426
     - 44
     - 561.9
     - 42.1
     - 1227.2
     - 14.7
     - 0
     - yes
     - 13.8
     - equivalent

The feature adds 4,743 cells and 1,093 registers to each readout input in its own synthesis (6,579 cells and 1,397 registers on commit bc6b33c, 11,322 and 2,490 on commit 1b2b2ed), and the laid-out ``gt_rin`` grows from 8,904 to 14,461 cells. The least hold margins left at BC are 3.8 ps in ``gt_csr``, 7.0 ps in ``gt_rin`` and 7.2 ps in ``gt_srp``.

Layout of the calibration RTL
-----------------------------

All thirteen units were laid out on the RTL of commit b099ca2, which holds the calibration sequencer ``gt_cal``, the histogram mask, the calibration registers and calibration events in ``gt_l1b`` and ``gt_evb``, and the descriptor and close valid that now leave ``gt_l1b`` and ``gt_rin`` from registers. ``gt_cal``, ``gt_rin``, ``gt_l1b``, ``gt_bxa``, ``gt_csr`` and ``gt_evb`` ran in one ``make pnr`` on four threads, and the other seven units one after another with ``make pnr-unit`` on three threads beside it, on a machine shared with simulation and equivalence jobs. In the first attempt ``gt_l1b`` missed hold at WC by 13.4 ps, from the read data of an L1A FIFO macro into the new descriptor register (``u_events.desc_q[577]``), with its repair aiming at 10 ps. In the second attempt (commit 1634181) the repair aims at 30 ps and a second repair after the clock tree may add buffers up to 40 percent of the cells, and ``gt_l1b`` passes. Every unit passes ``pnr/check.py``, and every routed netlist was proved equal to its RTL. The later commits of this tree change no RTL and no setting of another unit.

The port check on these thirteen layouts passes for all 28 connections. The descriptor of ``gt_l1b`` now arrives at ``gt_evb`` at 734.0 ps at WC against the normal budget of 781.2 ps, where it came at 1397.1 ps through logic before, and the close valid of ``gt_rin`` at 466.9 ps. The meta word and the read grant, the two inputs left at 52 percent of the period, arrive at 1219.3 ps and 1164.3 ps. The least margins are 8.7 ps early at BC on ``rin_evb_close`` and 47.2 ps late at WC on ``l1b_evb_desc``. The calibration mark that ``gt_cal`` gives ``gt_l1b`` is not among the inputs with a launching latency, so the check does not follow it (see the known issues of the README).

.. list-table::
   :header-rows: 1
   :widths: 12 8 6 8 8 7 7 7 7 5 6 6 9

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Routed
     - Minutes
     - Routed netlist
   * - ``gt_tcd``
     - 1,623
     - 0
     - 197
     - 82
     - 548.5
     - 29.2
     - 778.7
     - 17.5
     - 0
     - yes
     - 0.7
     - equivalent
   * - ``gt_lrx``
     - 1,625
     - 0
     - 239
     - 58
     - 1490.5
     - 38.7
     - 1653.5
     - 19.2
     - 0
     - yes
     - 0.9
     - equivalent
   * - ``gt_tet``
     - 6,137
     - 0
     - 765
     - 73
     - 869.8
     - 39.7
     - 1339.4
     - 18.2
     - 0
     - yes
     - 0.8
     - equivalent
   * - ``gt_ttx``
     - 7,681
     - 0
     - 997
     - 69
     - 1322.7
     - 63.3
     - 1606.6
     - 19.3
     - 0
     - yes
     - 0.8
     - equivalent
   * - ``gt_cal``
     - 1,743
     - 0
     - 218
     - 70
     - 816.8
     - 27.0
     - 908.6
     - 20.6
     - 0
     - yes
     - 0.8
     - equivalent
   * - ``gt_rin``
     - 14,353
     - 1
     - 3,393
     - 44
     - 432.6
     - 66.5
     - 721.6
     - 8.7
     - 0
     - yes
     - 0.9
     - equivalent
   * - ``gt_srp``
     - 37,553
     - 0
     - 4,691
     - 67
     - 817.3
     - 65.8
     - 1327.8
     - 7.2
     - 0
     - yes
     - 1.6
     - equivalent
   * - ``gt_clu``
     - 40,030
     - 0
     - 5,150
     - 60
     - 682.9
     - 59.0
     - 1370.2
     - 14.0
     - 0
     - yes
     - 1.9
     - equivalent
   * - ``gt_l1b``, first attempt
     - 66,999
     - 20
     - 59,447
     - 53
     - 380.9
     - -13.4
     - 1133.8
     - 16.2
     - 0
     - yes
     - 3.3
     - equivalent
   * - ``gt_l1b``, second attempt
     - 72,058
     - 20
     - 59,892
     - 53
     - 546.9
     - 44.3
     - 1213.0
     - 24.3
     - 0
     - yes
     - 5.6
     - equivalent
   * - ``gt_csr``
     - 171,109
     - 2
     - 27,268
     - 57
     - 856.1
     - 67.5
     - 1349.6
     - 2.8
     - 0
     - yes
     - 5.2
     - equivalent
   * - ``gt_evb``
     - 296,883
     - 8
     - 58,071
     - 85
     - 632.9
     - 118.5
     - 968.0
     - 39.4
     - 0
     - yes
     - 10.7
     - equivalent
   * - ``gt_bxa``
     - 251,543
     - 1
     - 35,543
     - 63
     - 358.3
     - 59.2
     - 687.8
     - 18.6
     - 0
     - yes
     - 8.4
     - equivalent
   * - ``gt_tpg``
     - 338,312
     - 0
     - 45,426
     - 44
     - 561.9
     - 42.1
     - 1227.2
     - 14.7
     - 0
     - yes
     - 23.5
     - equivalent

``gt_cal`` takes 1,743 cells after layout. It states no launching latency, so its inputs are timed with the chip figures. The least hold margins at BC are now 2.8 ps in ``gt_csr``, 7.2 ps in ``gt_srp`` and 8.7 ps in ``gt_rin``.

Layout of the transverse-energy RTL
-----------------------------------

All fourteen units were laid out on the RTL of commit 4258151, which holds ``gt_met``, the sum words of lane 2 in ``gt_ttx``, the sums in the candidate part of ``gt_l1b``, their words and status bit in ``gt_evb``, the shadow hold and the transverse-energy settings in ``gt_csr``, the fixed auto-align apply in ``gt_bxa``, the calibration crossing that ``gt_cal`` sends from registers, and the descriptor without a bubble with its two-entry read-ahead. The later commits of this tree change no RTL. Thirteen units ran in one ``make pnr`` on four threads on commit 8f43688, whose RTL differs only in ``gt_l1b_events``, which none of them holds, and ``gt_l1b`` and ``gt_evb`` ran with ``make pnr-unit`` on commit 4258151 beside it, on a machine shared with simulation, CI and equivalence jobs. In the first attempt global routing of ``gt_evb`` stopped on congestion (GRT-0232, 4 percent of the die above what detailed routing can fill) at a core utilization of 65 percent and a placement density of 0.70. In the second attempt, at 60 percent and 0.65 (now in ``pnr/config.mk``), ``gt_evb`` passes. Every unit passes ``pnr/check.py``, and every routed netlist was proved equal to its RTL.

The port check on these fourteen layouts passes for all 33 connections that it now follows. Besides the 28 of the previous set, it times the inputs of a unit with a launching latency that another unit drives at the chip figures (50 ps and 781.2 ps), which adds the calibration crossing of ``gt_cal`` into ``gt_l1b`` (earliest at 93.3 ps at BC, latest at 236.1 ps at WC, both from registers), the sums of ``gt_met`` into ``gt_l1b`` (127.9 ps and 286.3 ps) and the slot broadcast of ``gt_l1b`` into ``gt_evb``. The descriptor of ``gt_l1b`` with its read-ahead arrives at ``gt_evb`` at 718.0 ps at WC against 781.2 ps. The least margins are 8.6 ps early at BC on ``rin_evb_rd_data`` and 26.4 ps late at WC on ``csr_readout_cfg``.

.. list-table::
   :header-rows: 1
   :widths: 12 8 6 8 8 7 7 7 7 5 6 6 9

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Routed
     - Minutes
     - Routed netlist
   * - ``gt_tcd``
     - 1,623
     - 0
     - 197
     - 82
     - 548.5
     - 29.2
     - 778.7
     - 17.5
     - 0
     - yes
     - 1.1
     - equivalent
   * - ``gt_lrx``
     - 1,625
     - 0
     - 239
     - 58
     - 1490.5
     - 38.7
     - 1653.5
     - 19.2
     - 0
     - yes
     - 1.2
     - equivalent
   * - ``gt_tet``
     - 6,137
     - 0
     - 765
     - 73
     - 869.8
     - 39.7
     - 1339.4
     - 18.2
     - 0
     - yes
     - 1.4
     - equivalent
   * - ``gt_ttx``
     - 8,722
     - 0
     - 1,094
     - 70
     - 1353.7
     - 65.5
     - 1610.8
     - 19.7
     - 0
     - yes
     - 1.2
     - equivalent
   * - ``gt_cal``
     - 1,755
     - 0
     - 218
     - 70
     - 780.5
     - 25.7
     - 1307.1
     - 19.5
     - 0
     - yes
     - 1.1
     - equivalent
   * - ``gt_met``
     - 24,771
     - 0
     - 3,079
     - 69
     - 716.6
     - 61.5
     - 1423.4
     - 19.0
     - 0
     - yes
     - 3.9
     - equivalent
   * - ``gt_rin``
     - 14,438
     - 1
     - 3,430
     - 44
     - 532.5
     - 62.7
     - 767.9
     - 8.6
     - 0
     - yes
     - 1.5
     - equivalent
   * - ``gt_srp``
     - 37,553
     - 0
     - 4,691
     - 67
     - 817.3
     - 65.8
     - 1327.8
     - 7.2
     - 0
     - yes
     - 5.8
     - equivalent
   * - ``gt_clu``
     - 40,030
     - 0
     - 5,150
     - 60
     - 682.9
     - 59.0
     - 1370.2
     - 14.0
     - 0
     - yes
     - 3.9
     - equivalent
   * - ``gt_l1b``
     - 84,584
     - 20
     - 61,241
     - 54
     - 409.8
     - 48.0
     - 1175.5
     - 28.0
     - 0
     - yes
     - 15.9
     - equivalent
   * - ``gt_csr``
     - 187,505
     - 2
     - 30,155
     - 58
     - 415.1
     - 67.5
     - 1166.9
     - 5.1
     - 0
     - yes
     - 9.3
     - equivalent
   * - ``gt_evb``, second attempt
     - 298,705
     - 8
     - 58,108
     - 78
     - 599.1
     - 106.3
     - 952.0
     - 48.4
     - 0
     - yes
     - 53.1
     - equivalent
   * - ``gt_bxa``
     - 244,225
     - 1
     - 34,995
     - 63
     - 332.0
     - 65.3
     - 705.3
     - 14.7
     - 0
     - yes
     - 28.0
     - equivalent
   * - ``gt_tpg``
     - 338,312
     - 0
     - 45,426
     - 44
     - 561.9
     - 42.1
     - 1227.2
     - 14.7
     - 0
     - yes
     - 72.6
     - equivalent

``gt_met`` takes 24,771 cells after layout, from 15,593 in its own synthesis, with 61.5 ps of hold slack at WC and 19.0 ps at BC. The least hold margins at BC are now 5.1 ps in ``gt_csr``, 7.2 ps in ``gt_srp`` and 8.6 ps in ``gt_rin``.

Layout of the local-DAQ RTL
---------------------------

``gt_ldq`` and ``gt_csr`` were laid out on the RTL of commit 0dd34a0, which adds the local-DAQ unit and its registers, with ``make pnr-unit`` on three threads (``PNR_CORES=3``), on a machine shared with simulation and equivalence jobs at a load average of 1 to 9. In the first attempt (commit 6102ee4) both pass ``pnr/check.py``, and the port check failed on the late side at the tap: ``m_axis_tdata`` reached ``gt_ldq`` at 817.3 ps at WC and ``m_axis_tlast`` at 809.2 ps, against the 781.2 ps that ``gt_ldq`` assumed, both launched by output registers of ``gt_evb`` (``u_out.u_stream.present_q``) whose clock comes at 368 to 376 ps at WC. The spy buffer of ``gt_csr`` taps the same nets under the same assumption. In the second attempt (commit 5f6c3aa) both taps take 35 percent of the period (911.4 ps) as their maximum delay, and ``gt_ldq`` and ``gt_csr`` were laid out again. Both pass ``pnr/check.py``, every routed netlist was proved equal to its RTL, and the port check passes.

The RTL of the other units changed only in formatting since the transverse-energy layouts, so they were not laid out again for it. ``gt_evb`` was laid out again because the port check times the main stream in its layout, and ``gt_l1b`` and ``gt_tpg`` because the new layout of ``gt_csr`` drives their launched inputs. All three came out exactly as in `Layout of the transverse-energy RTL`_. ``gt_tcd``, ``gt_lrx``, ``gt_tet``, ``gt_ttx``, ``gt_cal``, ``gt_met``, ``gt_rin``, ``gt_srp``, ``gt_clu`` and ``gt_bxa`` were not laid out again, and the port check did not follow their connections in this set.

.. list-table::
   :header-rows: 1
   :widths: 12 8 6 8 8 7 7 7 7 5 6 6 9

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Routed
     - Minutes
     - Routed netlist
   * - ``gt_ldq``, first attempt
     - 11,486
     - 2
     - 7,143
     - 52
     - 976.8
     - 67.8
     - 1397.2
     - 18.8
     - 0
     - yes
     - 0.6
     - equivalent
   * - ``gt_ldq``, second attempt
     - 11,501
     - 2
     - 7,147
     - 52
     - 991.7
     - 67.8
     - 1405.9
     - 19.3
     - 0
     - yes
     - 0.7
     - equivalent
   * - ``gt_csr``, first attempt
     - 188,578
     - 2
     - 30,285
     - 58
     - 633.7
     - 65.3
     - 1284.7
     - 8.3
     - 0
     - yes
     - 4.6
     - equivalent
   * - ``gt_csr``, second attempt
     - 188,250
     - 2
     - 30,223
     - 58
     - 582.9
     - 65.5
     - 1193.9
     - 5.1
     - 0
     - yes
     - 4.4
     - equivalent
   * - ``gt_evb``
     - 298,705
     - 8
     - 58,108
     - 78
     - 599.1
     - 106.3
     - 952.0
     - 48.4
     - 0
     - yes
     - 7.4
     - equivalent
   * - ``gt_l1b``
     - 84,584
     - 20
     - 61,241
     - 54
     - 409.8
     - 48.0
     - 1175.5
     - 28.0
     - 0
     - yes
     - 2.4
     - equivalent
   * - ``gt_tpg``
     - 338,312
     - 0
     - 45,426
     - 44
     - 561.9
     - 42.1
     - 1227.2
     - 14.7
     - 0
     - yes
     - 16.6
     - equivalent

``gt_ldq`` takes 9,052 cells and 2,176 registers in its own synthesis and 11,501 cells after layout. Its earliest register clock is 137.9 ps at WC and 79.3 ps at BC, and its worst setup path at both corners runs from ``csr_ldq_cfg_write`` into the fill and room counters of ``gt_ldq_admit``. The least hold margins at BC are now 5.1 ps in ``gt_csr``, 7.2 ps in ``gt_srp`` and 8.6 ps in ``gt_rin``.

The port check was run with ``make pnr-ports PNR_UNITS="ldq csr evb l1b tpg"`` and ``PORTS_RECEIVERS`` naming ``ldq``, ``csr`` and the inputs of ``gt_evb``, ``gt_l1b`` and ``gt_tpg`` that ``gt_csr`` drives, and all 15 connections pass. The tap and the settings reach ``gt_ldq`` from registers, and so do the fill and pulses of ``gt_ldq`` into ``gt_csr``. The least margins are 55.1 ps early at BC on ``csr_tpg_cfg`` and 64.6 ps late at WC on the same input.

.. list-table::
   :header-rows: 1
   :widths: 24 22 9 9 9 9 18

   * - Sending output
     - Receiving input
     - Earliest, BC (ps)
     - Margin (ps)
     - Latest, WC (ps)
     - Margin (ps)
     - Path through
   * - ``gt_evb.m_axis_tdata``
     - ``gt_ldq.axis_ldq_tdata``
     - 292.6
     - 242.6
     - 817.3
     - 94.1
     -
   * - ``gt_evb.m_axis_tlast``
     - ``gt_ldq.axis_ldq_tlast``
     - 344.2
     - 294.2
     - 809.2
     - 102.2
     -
   * - ``gt_evb.m_axis_tvalid``
     - ``gt_ldq.axis_ldq_tvalid``
     - 367.1
     - 317.1
     - 737.1
     - 174.3
     -
   * - ``gt_csr.csr_ldq_cfg``
     - ``gt_ldq.csr_ldq_cfg``
     - 245.4
     - 195.4
     - 486.6
     - 294.6
     -
   * - ``gt_csr.csr_ldq_cfg_write``
     - ``gt_ldq.csr_ldq_cfg_write``
     - 244.1
     - 194.1
     - 472.3
     - 308.9
     -
   * - ``gt_evb.m_axis_tdata``
     - ``gt_csr.axis_csr_tdata``
     - 292.6
     - 242.6
     - 817.3
     - 94.1
     -
   * - ``gt_evb.m_axis_tlast``
     - ``gt_csr.axis_csr_tlast``
     - 344.2
     - 294.2
     - 809.2
     - 102.2
     -
   * - ``gt_evb.m_axis_tvalid``
     - ``gt_csr.axis_csr_tvalid``
     - 367.1
     - 317.1
     - 737.1
     - 174.3
     -
   * - ``gt_ldq.ldq_csr_copied``
     - ``gt_csr.ldq_csr_copied``
     - 144.6
     - 94.6
     - 301.8
     - 479.4
     -
   * - ``gt_ldq.ldq_csr_dropped``
     - ``gt_csr.ldq_csr_dropped``
     - 138.3
     - 88.3
     - 285.4
     - 495.8
     -
   * - ``gt_ldq.ldq_csr_fill``
     - ``gt_csr.ldq_csr_fill``
     - 145.1
     - 95.1
     - 322.9
     - 458.3
     -
   * - ``gt_csr.csr_readout_cfg``
     - ``gt_evb.csr_readout_cfg``
     - 242.3
     - 82.3
     - 690.7
     - 90.5
     -
   * - ``gt_csr.csr_inject``
     - ``gt_l1b.csr_inject``
     - 259.7
     - 99.7
     - 705.0
     - 76.2
     -
   * - ``gt_csr.csr_readout_cfg``
     - ``gt_l1b.csr_readout_cfg``
     - 242.3
     - 82.3
     - 690.7
     - 90.5
     -
   * - ``gt_csr.csr_tpg_cfg``
     - ``gt_tpg.csr_tpg_cfg``
     - 235.1
     - 55.1
     - 716.6
     - 64.6
     -

The chip inputs of ``gt_ldq`` (``ldq_axis_tready`` and ``m_axis_tready``) were timed with the block's 50 ps and 781.2 ps. Its chip outputs leave registers, and their window in the layout runs from -30.0 ps at BC (a hold uncertainty of 20 ps less the 50 ps minimum output delay) to 1772.8 ps at WC.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Output of gt_ldq
     - Earliest, BC (ps)
     - Margin (ps)
     - Latest, WC (ps)
     - Margin (ps)
   * - ``ldq_axis_tdata``
     - 160.9
     - 190.9
     - 342.2
     - 1430.6
   * - ``ldq_axis_tlast``
     - 171.0
     - 201.0
     - 347.7
     - 1425.1
   * - ``ldq_axis_tvalid``
     - 189.5
     - 219.5
     - 402.6
     - 1370.2


Layout of the RAM read-data RTL
-------------------------------

All fifteen units were laid out with ``make pnr-unit`` on three threads (``PNR_CORES=3``), two at a time, on a machine shared with simulation, proof, synthesis and gate-level jobs at a load average of 7 to 16. ``gt_l1b``, whose L1A FIFO read-ahead now takes the RAM's read data into two registers in the cycle after each read, ran on commit e16898a. ``gt_bxa``, whose auto-align no longer counts the apply in the cycle of a BC0-tagged last capture, ran on commit c84df1b, and the other thirteen units, ``gt_ldq`` with its next-pair register among them, on commit ce6ad5d. Since those commits the RTL has changed only in ``gt_l1b`` after commit ce6ad5d, and, after commit c84df1b, in units other than ``gt_bxa`` and in the shared package, whose change moves the fragment header structure that ``gt_bxa`` does not use. Every unit passed ``pnr/check.py`` in its first attempt, and every routed netlist was proved equal to its RTL.

``gt_l1b`` has 82,114 cells after layout, 2,470 fewer than in the transverse-energy set although its second read-ahead register adds 858 flops, and its WC setup slack fell from 409.8 ps to 197.9 ps, the least of the fifteen units. ``gt_ldq`` has 12,488 cells, 987 more than before with its 256-bit next-pair register, and 940.7 ps of WC setup slack. The least hold margins at BC are 5.1 ps in ``gt_csr``, 7.2 ps in ``gt_srp`` and 8.6 ps in ``gt_rin``, as before.

The port check (``make pnr-ports`` on the fifteen layouts, every receiver checked) passes for all 44 connections that it follows, and the outputs of the local-DAQ port are within the block's port delays. The descriptor of ``gt_l1b`` reaches ``gt_evb`` at 664.5 ps at WC against 781.2 ps. The least margins are 8.6 ps early at BC on ``rin_evb_rd_data`` and 64.6 ps late at WC on ``csr_tpg_cfg``.

.. list-table::
   :header-rows: 1
   :widths: 12 8 6 8 8 7 7 7 7 5 6 6 9

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Routed
     - Minutes
     - Routed netlist
   * - ``gt_tcd``
     - 1,623
     - 0
     - 197
     - 82
     - 548.5
     - 29.2
     - 778.7
     - 17.5
     - 0
     - yes
     - 0.6
     - equivalent
   * - ``gt_lrx``
     - 1,625
     - 0
     - 239
     - 58
     - 1490.5
     - 38.7
     - 1653.5
     - 19.2
     - 0
     - yes
     - 0.5
     - equivalent
   * - ``gt_tet``
     - 6,137
     - 0
     - 765
     - 73
     - 869.8
     - 39.7
     - 1339.4
     - 18.2
     - 0
     - yes
     - 0.6
     - equivalent
   * - ``gt_ttx``
     - 8,722
     - 0
     - 1,094
     - 70
     - 1353.7
     - 65.5
     - 1610.8
     - 19.7
     - 0
     - yes
     - 0.6
     - equivalent
   * - ``gt_rin``
     - 14,438
     - 1
     - 3,430
     - 44
     - 532.5
     - 62.7
     - 767.9
     - 8.6
     - 0
     - yes
     - 1.2
     - equivalent
   * - ``gt_srp``
     - 37,553
     - 0
     - 4,691
     - 67
     - 817.3
     - 65.8
     - 1327.8
     - 7.2
     - 0
     - yes
     - 1.1
     - equivalent
   * - ``gt_clu``
     - 40,030
     - 0
     - 5,150
     - 60
     - 682.9
     - 59.0
     - 1370.2
     - 14.0
     - 0
     - yes
     - 1.2
     - equivalent
   * - ``gt_cal``
     - 1,755
     - 0
     - 218
     - 70
     - 780.5
     - 25.7
     - 1307.1
     - 19.5
     - 0
     - yes
     - 0.5
     - equivalent
   * - ``gt_l1b``
     - 82,114
     - 20
     - 61,286
     - 53
     - 197.9
     - 44.8
     - 1080.9
     - 24.2
     - 0
     - yes
     - 8.1
     - equivalent
   * - ``gt_csr``
     - 188,250
     - 2
     - 30,223
     - 58
     - 582.9
     - 65.5
     - 1193.9
     - 5.1
     - 0
     - yes
     - 11.3
     - equivalent
   * - ``gt_evb``
     - 298,705
     - 8
     - 58,108
     - 78
     - 599.1
     - 106.3
     - 952.0
     - 48.4
     - 0
     - yes
     - 13.3
     - equivalent
   * - ``gt_bxa``
     - 257,067
     - 1
     - 35,983
     - 64
     - 221.2
     - 61.7
     - 662.1
     - 12.6
     - 0
     - yes
     - 5.9
     - equivalent
   * - ``gt_tpg``
     - 338,312
     - 0
     - 45,426
     - 44
     - 561.9
     - 42.1
     - 1227.2
     - 14.7
     - 0
     - yes
     - 20.5
     - equivalent
   * - ``gt_met``
     - 24,771
     - 0
     - 3,079
     - 69
     - 716.6
     - 61.5
     - 1423.4
     - 19.0
     - 0
     - yes
     - 1.1
     - equivalent
   * - ``gt_ldq``
     - 12,488
     - 2
     - 7,274
     - 52
     - 940.7
     - 65.9
     - 1377.0
     - 14.9
     - 0
     - yes
     - 0.9
     - equivalent

Not run
-------

``gt_top`` was not laid out as one block. No KLayout DRC or LVS was run on the final GDS, and no gate-level simulation was run on the routed netlists.

Layout
======

The block is laid out unit by unit in ASAP7, because the whole design, with its 32 link receivers and 32 readout inputs, is about 930,000 cells after synthesis. Every unit top goes through the same synthesis script as ``make synth``, then the stock OpenROAD-flow-scripts for ASAP7 from floorplan to final GDS with the router, under one configuration (``pnr/config.mk``) and one SDC (``syn/gt_top.sdc``). The SDC constrains every port of any top with ``all_inputs`` and ``all_outputs``, so a unit is timed at 384 MHz with the same separate minimum (50 ps) and maximum (30 percent of the period) port delays as the block. The commands of each tool are in ``tools/tools.mk`` and ``tools/README.rst``.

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
* the routed netlist is proved equal to the RTL.

A missing report, section or figure, a line that cannot be read and a check that did not end with a verdict all fail the unit. The worst path of each corner and check is kept in ``reports/asap7/gt_<unit>/base/6_signoff.rpt`` of the flow folder.

Units
-----

Every unit type was synthesized alone first to measure its size. All eleven fit the time and the memory of the machine, so all are laid out. ``gt_lrx`` and ``gt_rin`` have 32 identical instances in the block and are laid out once.

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - Unit
     - Cells after synthesis
     - Macros
     - Contents
   * - gt_tcd
     - 643
     -
     - timing, throttle and counters, the smallest control unit
   * - gt_lrx
     - 1,345
     -
     - trigger link receiver, one of 32
   * - gt_tet
     - 3,225
     -
     - adder tree of the total energy
   * - gt_ttx
     - 3,595
     -
     - output lanes with CRC-16
   * - gt_rin
     - 6,620
     - 1
     - readout input with its derandomizer macro, one of 32
   * - gt_srp
     - 23,745
     -
     - halo ports and the 3 x 3 dilation
   * - gt_l1b
     - 27,592
     - 15
     - latency buffer and L1A FIFO, the unit with the most macros
   * - gt_csr
     - 97,569
     - 2
     - registers, counters and scrub, with the spy buffer macros
   * - gt_evb
     - 137,237
     - 8
     - event builder with its block FIFO macros
   * - gt_bxa
     - 169,314
     - 1
     - alignment rings with the histogram macro
   * - gt_tpg
     - 211,371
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
     - 50, gt_rin 40, gt_evb 65, gt_tpg 35
     - see the notes below
   * - ``CORE_ASPECT_RATIO``
     - 1, gt_rin 1.6
     - the derandomizer macro is 84 um tall
   * - ``PLACE_DENSITY``
     - 0.60, gt_evb 0.70, gt_tpg 0.50
     - see the notes below
   * - ``CORE_MARGIN``
     - 2 um
     -
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - a path into the histogram macro of gt_bxa met hold at repair and missed it by 0.4 ps at BC after extraction
   * - ``PRE_FLOORPLAN_TCL``, ``PRE_GLOBAL_PLACE_TCL``
     - ``pnr/data_pins.tcl``
     - recovery and removal checks are off before placement, so only data pins are timed while reset nets are unbuffered (a unit's ``rst_n`` is a port and false-pathed anyway)
   * - ``POST_FINAL_REPORT_TCL``
     - ``pnr/signoff.tcl``
     - cell counts, routing state, area and the worst path per corner and check

The power grid is the platform's own, with M1 and M2 rails, M5 and M6 straps, and a grid around each macro that joins its M4 pins to M5. The SDC is used as written. Its only exception is the false path from ``rst_n``, whose reason is given in the SDC itself.

``gt_rin`` does not fit a square core at 50 percent, because its macro is taller than the core's side, so it gets a tall core. ``gt_tpg`` at 50 percent left 15 percent of the die over the routing capacity in global routing, and the flow stopped. ``gt_evb`` gets a smaller die because its clock tree latency has to be covered by hold buffers on every input port (see below).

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
     - 888
     - 0
     - 123
     - 62
     - 1182.1
     - 32.3
     - 1491.5
     - 20.1
     - 0
     - yes
     - 0.6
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
     - 0.7
     - equivalent
   * - gt_tet
     - 4,320
     - 0
     - 571
     - 61
     - 609.1
     - 44.9
     - 1217.3
     - 19.4
     - 0
     - yes
     - 0.7
     - equivalent
   * - gt_ttx
     - 5,713
     - 0
     - 731
     - 68
     - 1341.7
     - 50.9
     - 1637.6
     - 19.0
     - 0
     - yes
     - 0.7
     - equivalent
   * - gt_rin
     - 8,403
     - 1
     - 2,557
     - 43
     - 684.3
     - 61.5
     - 843.5
     - 19.9
     - 0
     - yes
     - 0.8
     - equivalent
   * - gt_srp
     - 35,824
     - 0
     - 4,581
     - 66
     - 929.9
     - 65.5
     - 1363.4
     - 19.5
     - 0
     - yes
     - 1.0
     - equivalent
   * - gt_l1b
     - 50,264
     - 15
     - 44,779
     - 53
     - 19.2
     - **-127.2**
     - 633.5
     - **-89.8**
     - 0
     - yes
     - 2.3
     - equivalent
   * - gt_csr
     - 133,817
     - 2
     - 21,752
     - 59
     - 444.4
     - 65.0
     - 1131.2
     - 19.9
     - 0
     - yes
     - 2.6
     - equivalent
   * - gt_evb
     - 222,422
     - 8
     - 51,002
     - 77
     - 375.4
     - 38.5
     - 758.0
     - **-15.8**
     - 0
     - yes
     - 4.8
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
     - 4.6
     - equivalent
   * - gt_tpg
     - 307,287
     - 0
     - 40,918
     - 44
     - 466.5
     - 48.3
     - 1192.2
     - 14.7
     - 0
     - yes
     - 16.0
     - equivalent

The whole run took 40 minutes. Nine units pass. ``gt_l1b`` and ``gt_evb`` miss hold, and ``make pnr`` fails on them.

Layout was tried with other settings before these were chosen, with ``make pnr-unit PNR_UNIT=<unit> PNR_SETTINGS="..."``.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Unit
     - Utilization, density, hold margin
     - Result
   * - gt_rin
     - 50, 0.60, 0 ps
     - floorplan refused, the 84 um macro does not fit a 69 um core
   * - gt_l1b
     - 50, 0.60, 0 ps
     - routed, WC hold -277.1 ps, BC hold -168.6 ps, WC setup 27.1 ps
   * - gt_l1b
     - 70, 0.70, 0 ps
     - routed, WC hold -360.8 ps, BC hold -196.0 ps
   * - gt_evb
     - 50, 0.60, 0 ps
     - routed, WC hold -26.3 ps, BC hold -35.4 ps
   * - gt_evb
     - 65, 0.70, 0 ps
     - routed, WC hold 18.1 ps, BC hold -13.0 ps into a block FIFO macro
   * - gt_bxa
     - 50, 0.60, 0 ps
     - routed, BC hold -0.4 ps into the histogram macro
   * - gt_bxa
     - 50, 0.60, 20 ps
     - passes, same figures as the table above
   * - gt_tpg
     - 50, 0.60, 20 ps
     - global routing stopped on congestion after 28 minutes
   * - gt_tpg
     - 35, 0.50, 20 ps
     - passes, same figures as the table above

Timing misses
-------------

Both misses are hold misses, and in both units the timing repair stopped at its buffer limit, a fixed share of the design's cells, with paths still short. The SDC gives every input a minimum delay of 50 ps from the clock edge at the port, while the registers see the clock only after the unit's own clock tree. Each path from an input port therefore needs hold buffers for nearly the whole tree latency, and in these two units the tree is long. In the block, most of these inputs come from registers of other units on the same tree, so the unit's SDC is pessimistic there, but it is the block's SDC and is used as written.

.. list-table::
   :header-rows: 1
   :widths: 10 30 12 48

   * - Unit
     - Clock tree as built
     - Worst hold
     - Worst path
   * - gt_l1b
     - latency 234 to 556 ps, skew 322 ps, 15 macros over 39,000 um2 of an 85,000 um2 core
     - WC -127.2 ps, BC -89.8 ps
     - from port ``tpg_l1b_prim[329]`` to ``u_lbuf.prim_index_q[9]``, whose clock arrives at 484 ps
   * - gt_evb
     - latency 335 to 363 ps, skew 28 ps
     - BC -15.8 ps (WC met)
     - from ``u_core.g_builder[0].u_build.write_data_q[56]`` to pin ``wd_in[56]`` of the block FIFO macro of builder 0, whose hold time is 50 ps at both corners

The best figures are those of the results table, which came from the configuration as committed. ``gt_l1b`` and ``gt_evb`` were each tried twice before with other settings, and no attempt met hold. A shorter clock tree, from a macro placement that keeps the registers together, or port delays stated against the tree would remove most of the padding. Neither was tried, because the first is floorplanning by hand and the second changes the constraints.

Not run
-------

``gt_top`` was not laid out as one block. No KLayout DRC or LVS was run on the final GDS, and no gate-level simulation was run on the routed netlists.

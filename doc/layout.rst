Layout
======

The block is laid out unit by unit in ASAP7, because the whole design is about 1.19 million cells after synthesis. Each of the fifteen unit tops is synthesized alone with the script of ``make synth`` and then laid out by the stock OpenROAD-flow-scripts for ASAP7, from floorplan to final GDS, under one configuration (``pnr/config.mk``) and one SDC (``syn/gt_top.sdc``). ``gt_lrx`` and ``gt_rin`` have 32 instances each in ``gt_top`` and are laid out once, ``gt_rin`` with ``LINK_INDEX`` 0. Every unit layout has its own clock tree, and the wires between units belong to no layout. The commands of each tool are in ``tools/``.

Units
-----

Cells after synthesis are those of the runs in `Results`_.

.. csv-table::
   :header: "Unit", "Instances", "Macros", "Cells after synthesis", "Contents"
   :widths: 10 10 8 12 60

   "gt_tcd", 1, 0, "804", "timing, throttle and counters"
   "gt_cal", 1, 0, "1,017", "calibration sequencer"
   "gt_lrx", 32, 0, "1,345", "trigger link receiver"
   "gt_tet", 1, 0, "3,651", "adder tree of the total energy and the window"
   "gt_ttx", 1, 0, "5,196", "output lanes with CRC-16"
   "gt_ldq", 1, 2, "10,034", "local-DAQ selection, admission, pair writer and reader, with the two buffer macros"
   "gt_rin", 32, 1, "11,170", "readout input with its derandomizer macro"
   "gt_met", 1, 0, "15,671", "transverse-energy sums, with 16 multipliers shared over the crossing"
   "gt_srp", 1, 0, "23,748", "halo ports and the 3 x 3 dilation"
   "gt_clu", 1, 0, "30,603", "cluster finder, with its seeds, 3 x 3 sums, isolation and compaction in flops"
   "gt_l1b", 1, 20, "43,662", "latency buffer with the candidate column and the L1A FIFO"
   "gt_csr", 1, 2, "141,359", "registers, counters and scrub, with the spy buffer macros"
   "gt_evb", 1, 8, "151,636", "event builder with its block FIFO macros"
   "gt_bxa", 1, 1, "169,790", "alignment rings with the histogram macro"
   "gt_tpg", 1, 0, "240,372", "FIR engines, peak finder, strip map and compression"

Flow
----

``make pnr`` lays out the units of ``PNR_UNITS`` (all fifteen by default) one after the other, and ``make pnr-unit PNR_UNIT=tcd`` lays out one. For each unit it does the following in ``build/pnr/<unit>``:

#. Synthesis of ``gt_<unit>`` at the slow corner with 550 ps of the period held back for the layout (``SYN_MARGIN``), as in ``make synth``.
#. The stock flow on the synthesized netlist and the SDC, in place of the flow's own synthesis, from floorplan through placement, clock tree, global and detailed routing and fill to the final report, on ``PNR_CORES`` threads (4 by default).
#. The equivalence check of the routed netlist (``6_final.v``) against the unit's RTL.
#. ``pnr/check.py --equiv`` on the unit folder.

After the last unit, ``make pnr`` runs ``pnr/check.py`` on all the units, which prints one row per unit, and then the port check (`Port check`_). It fails if any unit or connection fails.

Sign-off check
--------------

``pnr/signoff.tcl`` runs after the flow's final report and writes ``reports/asap7/gt_<unit>/base/6_signoff.rpt`` in the flow folder: the cell counts, the routing state, the area, the worst path of each corner and check, the earliest and latest register clock of each corner and the latest minimum delay of an input. Timing there uses the parasitics extracted from the routed wires and a propagated clock. ``pnr/check.py`` reads it with the router's logs and the verdict of the equivalence check, and a unit passes only if all of the following hold:

* Every net is routed.
* The router's last pass and its DRC report both count zero violations.
* Setup, hold, recovery and removal slack are not negative at the slow (WC) or the fast (BC) corner, and recovery and removal each have a timed path at both corners.
* The latest minimum delay of an input is 50 ps plus the launching latency that the SDC states for the unit (none for most units), which shows that the figure took effect, and that latency is no later than the earliest register clock of the layout at WC and at BC.
* The routed netlist is proved equal to the RTL.

A missing report, section or figure, a line that cannot be read and an equivalence check without a verdict fail the unit.

Configuration
-------------

``pnr/config.mk`` takes the top, the netlist and the SDC from the make line and sets the flow's variables. The defaults apply to every unit.

.. list-table::
   :header-rows: 1
   :widths: 30 24 46

   * - Variable
     - Value
     - Reason
   * - ``CORNER``, ``CORNERS``
     - WC, then WC and BC
     - Both corners are timed and repaired, and the slow corner is the main one.
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - RVT cells of the corner and the macros
     - The macros' Liberty has a single corner, which serves both.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the nine fakeram macros of the RAM wrapper
     - Any unit top can be laid out from the one configuration.
   * - ``MACRO_PLACE_HALO``
     - 2 2 (um)
     - Cells are kept off the macros' pins.
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The platform has no GDS for the macros, so they stay empty cells in the final GDS.
   * - ``CORE_UTILIZATION``, ``CORE_ASPECT_RATIO``, ``CORE_MARGIN``
     - 50 percent, 1, 2 um
     -
   * - ``PLACE_DENSITY``
     - 0.60
     -
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - A path into a macro pin that met hold at repair missed it at BC once the routed wires were extracted.
   * - ``HOLD_BUFFER_PERCENT``
     - not set
     - Hold repair keeps its own limit of 20 percent of the cells as buffers.
   * - ``POST_CTS_TCL``
     - ``pnr/post_cts.tcl``
     - After the clock tree, ``pnr/hold_buffers.tcl`` repairs hold a second time with the allowance of a unit that sets ``HOLD_BUFFER_PERCENT``, and ``pnr/reset_delay.tcl`` delays the reset (`Port delays of the unit tops`_).
   * - ``PRE_FLOORPLAN_TCL``, ``PRE_GLOBAL_PLACE_TCL``
     - ``pnr/data_pins.tcl``
     - Recovery and removal checks are off in these steps, so only data pins are timed while the reset nets are unbuffered and their fanout would steer repair and placement.
   * - ``POST_FINAL_REPORT_TCL``
     - ``pnr/signoff.tcl``
     - It writes the sign-off report.

The power grid is the platform's own, with M1 and M2 rails, M5 and M6 straps, and a grid around each macro that joins its M4 pins to M5. Six units differ from the defaults.

.. list-table::
   :header-rows: 1
   :widths: 10 36 54

   * - Unit
     - Settings
     - Reason
   * - gt_rin
     - ``CORE_UTILIZATION`` 40, ``CORE_ASPECT_RATIO`` 1.6
     - The derandomizer macro is 84 um tall, more than the side of a square core at 50 percent.
   * - gt_tpg
     - ``CORE_UTILIZATION`` 35, ``PLACE_DENSITY`` 0.50
     - The strip map and the FIR engines need more room for wires, and at 50 percent global routing left 15 percent of the die over its capacity.
   * - gt_evb
     - ``CORE_UTILIZATION`` 60, ``PLACE_DENSITY`` 0.60
     - A small die shortens the clock tree whose latency the hold of the inputs has to cover, but at a density of 0.65 global routing stopped on congestion, and at 55 percent hold repair ran out of buffers.
   * - gt_evb
     - ``HOLD_SLACK_MARGIN`` 60 ps, ``HOLD_BUFFER_PERCENT`` 40
     - A builder's write data into a block FIFO macro lost 25.6 ps of hold slack between repair and extraction, and at 40 ps the repair reached its buffer limit with that path 20.2 ps short.
   * - gt_l1b
     - ``HOLD_SLACK_MARGIN`` 30 ps, ``HOLD_BUFFER_PERCENT`` 40
     - The input ports need hold buffers for a clock tree of up to 615 ps at WC, and at 10 ps the read data of an L1A FIFO macro into the descriptor register missed hold at WC by 13.4 ps.
   * - gt_tcd
     - ``HOLD_BUFFER_PERCENT`` 100
     - The unit is small, and its held outputs (`Port delays of the unit tops`_) need more hold buffers than 20 percent of its cells.
   * - gt_met
     - ``HOLD_BUFFER_PERCENT`` 40
     - The energies from ``gt_tpg`` enter registers straight from the ports at 50 ps, and their hold buffers outnumber 20 percent of the cells.

Port delays of the unit tops
----------------------------

The SDC constrains every top alike. The clock ``clk`` has a period of 2604 ps (384 MHz), a setup uncertainty of 50 ps and a hold uncertainty of 20 ps. Every other port is synchronous to ``clk`` and has a minimum delay of 50 ps and a maximum delay of 30 percent of the period (781.2 ps), in and out, as a chip port of the block. The exceptions below each carry their reason in the SDC as well.

.. list-table::
   :header-rows: 1
   :widths: 20 32 12 36

   * - Exception
     - Ports
     - Figure (ps)
     - Reason
   * - minimum input delay with a launching latency
     - inputs of ``gt_l1b``, ``gt_evb`` and ``gt_tpg`` that another unit drives, as the SDC lists them
     - 160, 160 and 180
     - These inputs are launched by registers on the block's clock tree, so they change no earlier than that register's clock plus 50 ps.
   * - negative minimum output delay
     - outputs of ``gt_tcd``, ``gt_tet``, ``gt_srp``, ``gt_clu``, ``gt_csr``, ``gt_rin`` and ``gt_bxa`` that drive those inputs
     - -180, -180, -180, -180, -210, -140 and -160
     - The sending unit's own tree is shorter than the latency that the receiver assumes, so its hold repair holds these outputs.
   * - maximum input delay of 52 percent of the period
     - ``rin_evb_meta`` and ``rin_evb_rd_gnt`` of ``gt_evb``
     - 1354.1
     - Both answer requests of ``gt_evb`` in the same cycle, so their paths leave ``gt_evb``, cross ``gt_rin`` and return.
   * - maximum input delay of 35 percent of the period
     - the main-stream taps of ``gt_ldq`` and ``gt_csr``
     - 911.4
     - The stream leaves output registers of ``gt_evb`` late in its tree (368 to 376 ps at WC), and both taps take it straight into registers.
   * - false path
     - ``rst_n`` of ``gt_top``
     -
     - The chip's reset is asynchronous and enters only the reset synchronizer.

The ``rst_n`` of a unit top is the synchronized reset, which a register of ``gt_top`` launches on the block's clock. It is therefore timed like the unit's other inputs, with a minimum delay of 50 ps and a maximum delay of 30 percent of the period, and the recovery and removal of every asynchronous clear are checked at both corners. The reset tree that repair builds from that input is shorter than the clock tree, and hold repair does not look at asynchronous clears, so removal would fail. After the clock tree, ``pnr/reset_delay.tcl`` therefore adds buffers in series at the root of the reset net, up to 64, until the worst removal slack of both corners reaches the unit's hold margin, and stops early if the worst recovery slack falls below that margin. The buffers are kept from later repairs.

In the block, a register that launches into another unit sees the clock only after the block's tree. A unit top timed with 50 ps on such an input needs hold buffers for nearly the whole latency of its own tree on every path from it, and in ``gt_l1b`` and ``gt_evb`` hold repair then reached its buffer limit with paths still short. ``gt_tpg`` missed setup through the hold buffers on its input paths. These three units therefore state a launching latency, which is added to the minimum delay of every input that another unit drives. It must be no later than the earliest register clock of the unit's own layout, because the launching register sits on the same tree in the block, and ``pnr/check.py`` compares the two at both corners. SDC port delays have no corner, so one figure serves both, and BC, where the tree is faster, bounds it. The clock tree changes with the constraints, so each figure is kept below the earliest register clocks measured. The figure of ``gt_tpg`` also keeps its minimum input delay (180 ps) under the earliest arrival of the ``gt_bxa`` outputs without hold buffers (217 ps at BC), so ``gt_tpg`` repairs the rest of the hold on its own inputs.

.. csv-table::
   :header: "Unit", "Launching latency (ps)", "Earliest register clock, WC (ps)", "Earliest register clock, BC (ps)", "Inputs driven by other units"
   :widths: 10 12 12 12 54

   "gt_l1b", 110, "223.9", "151.5", "``tcd_timing``, ``tcd_throttle``, ``csr_readout_cfg``, ``csr_inject``, ``tpg_l1b_prim``, ``tpg_l1b_valid``, ``tet_l1b_sums``, ``tet_l1b_valid``, ``srp_l1b_flags``, ``srp_l1b_valid``, ``clu_l1b_cand``, ``clu_l1b_valid``, ``evb_l1b_release``, ``evb_l1b_desc_pop``"
   "gt_evb", 110, "277.0", "158.8", "``tcd_timing``, ``csr_readout_cfg``, ``rin_evb_close``, ``rin_evb_close_valid``, ``rin_evb_meta``, ``rin_evb_rd_gnt``, ``rin_evb_rd_valid``, ``rin_evb_rd_data``, ``rin_evb_rd_double``, ``l1b_evb_desc``, ``l1b_evb_desc_valid``"
   "gt_tpg", 130, "370.7", "224.8", "``csr_tpg_cfg``, ``bxa_tpg_aligned``, ``bxa_tpg_valid``"

The earliest register clocks are those of the layouts in `Results`_. The other inputs of these units keep 50 ps: the chip port ``m_axis_tready`` of ``gt_evb``, ``rst_n``, and the inputs that another unit drives without the latency (``cal_l1b_crossing``, ``met_l1b_sums`` and ``met_l1b_valid`` of ``gt_l1b``, ``l1b_rin_bcast`` and ``l1b_rin_bcast_valid`` of ``gt_evb``).

An output that drives an input with a launching latency must change no earlier than the receiver assumes, although the sending unit's tree is shorter. It gets a minimum output delay of 20 ps (the hold uncertainty, which the check adds again) less the held time, so the sending unit's hold repair holds it.

.. csv-table::
   :header: "Sending unit", "Held outputs", "Receivers", "Held until (ps)"
   :widths: 12 52 16 20

   "gt_tcd", "``tcd_timing``, ``tcd_throttle``", "gt_l1b, gt_evb", 200
   "gt_tet", "``tet_sums``, ``tet_sums_valid``", "gt_l1b", 200
   "gt_srp", "``srp_l1b_flags``, ``srp_l1b_valid``", "gt_l1b", 200
   "gt_clu", "``clu_cand``, ``clu_cand_valid``", "gt_l1b", 200
   "gt_csr", "``csr_tpg_cfg``, ``csr_readout_cfg``, ``csr_inject``", "gt_tpg, gt_l1b, gt_evb", 230
   "gt_rin", "``rin_evb_close``, ``rin_evb_close_valid``, ``rin_evb_meta``, ``rin_evb_rd_gnt``, ``rin_evb_rd_valid``, ``rin_evb_rd_data``, ``rin_evb_rd_double``", "gt_evb", 160
   "gt_bxa", "``bxa_tpg_aligned``, ``bxa_tpg_valid``", "gt_tpg", 180

``gt_ldq`` states no launching latency. Its inputs from other units, the main stream of ``gt_evb`` and the settings and write strobe of ``gt_csr``, go straight into registers of a small unit whose short tree the hold repair covers at 50 ps, so no sender holds its outputs for it.

Port check
----------

``pnr/ports.py`` checks the port delays of the receiving layouts against the sending units' own layouts. For each checked input it finds the driving unit output in ``gt_top`` and times that output in the sending layout with ``pnr/ports.tcl``, from the final netlist, the extracted parasitics and the propagated clock. The earliest arrival at BC, counted from the ideal clock edge, must be no earlier than the minimum delay of the input, and the latest arrival at WC no later than its maximum delay. Where the output is also reached from an input of the sending unit, the delay through that unit is added to the arrival of the output that drives the input, timed in its own layout, and any bit of the driving output is paired with any bit of the path through, which can only widen the range.

The checked inputs are every input of ``gt_l1b``, ``gt_evb`` and ``gt_tpg`` that another unit drives, with or without the launching latency, every such input of ``gt_ldq``, and the main-stream taps and the local-DAQ fill and pulses into ``gt_csr`` (the table ``CHECKED_INPUTS``), 44 connections in all. The chip ports of ``gt_ldq`` are checked against the block's port delays: an input must have been timed with 50 ps and 781.2 ps, and an output must arrive within the window that its output delays leave in the layout. ``rst_n`` is not followed, because its sender is the reset synchronizer of ``gt_top``, which is not laid out alone. A path through two units, a sending unit that is not among the layouts and a missing report fail the check.

``make pnr-ports`` runs the check alone on the layouts of ``PNR_UNITS`` already in the build folder. ``PORTS_RECEIVERS`` names the units whose inputs are checked, or single inputs as ``unit.input``, and the other layouts then only time the outputs that drive them.

Results
-------

Each row is the layout of one unit in ``build/pnr``, made with ``make pnr-unit`` on two to six threads, up to three units at a time, on a machine shared with other jobs, from the RTL, SDC and configuration of this tree. All fifteen units pass ``pnr/check.py --equiv``. Cells count every placed cell but fill, tap and end cells, so they include the clock tree, the repair buffers and the reset delay. Area and utilization are the router's, macros included. Slacks are in ps, and the minutes are the wall time of the flow alone, without synthesis and the equivalence check.

The least setup slack is 188.9 ps at WC in ``gt_l1b``. The least hold slacks are 8.0 ps in ``gt_srp`` and 8.4 ps in ``gt_rin``, both at BC, and the least removal slack is 33.4 ps in ``gt_lrx`` at BC.

.. csv-table::
   :header: "Unit", "Cells", "Macros", "Area (um2)", "Utilization (%)", "WC setup", "WC hold", "BC setup", "BC hold", "WC recovery", "WC removal", "BC recovery", "BC removal", "DRC", "Routed", "Minutes", "Routed netlist"
   :widths: 8 7 5 6 6 6 5 6 5 6 6 6 6 4 5 5 8

   "gt_tcd", "1,614", 0, "197", 82, 566.6, 33.9, 786.9, 19.6, 1602.1, 43.8, 1695.0, 36.6, 0, yes, 0.5, equivalent
   "gt_cal", "1,761", 0, "220", 71, 801.1, 23.4, 1301.8, 20.4, 1702.2, 54.4, 1743.1, 38.0, 0, yes, 0.5, equivalent
   "gt_lrx", "1,629", 0, "240", 58, 1491.3, 38.6, 1653.6, 19.1, 1599.9, 39.8, 1690.3, 33.4, 0, yes, 0.9, equivalent
   "gt_tet", "6,159", 0, "766", 73, 865.2, 41.7, 1336.0, 19.1, 1589.0, 60.8, 1693.4, 40.5, 0, yes, 1.3, equivalent
   "gt_ttx", "8,726", 0, "1,094", 70, 1352.6, 64.8, 1610.6, 19.6, 1580.2, 61.6, 1686.0, 35.7, 0, yes, 0.6, equivalent
   "gt_ldq", "12,664", 2, "7,297", 52, 931.0, 67.9, 1375.9, 12.7, 1269.2, 133.9, 1548.5, 67.0, 0, yes, 0.8, equivalent
   "gt_rin", "14,457", 1, "3,430", 44, 533.2, 61.7, 767.2, 8.4, 1435.9, 66.3, 1615.4, 35.9, 0, yes, 1.1, equivalent
   "gt_met", "25,566", 0, "3,133", 70, 704.4, 67.7, 1464.1, 20.1, 1456.2, 88.7, 1630.7, 44.7, 0, yes, 0.7, equivalent
   "gt_srp", "37,475", 0, "4,685", 67, 809.2, 65.5, 1318.2, 8.0, 1193.7, 101.7, 1510.4, 45.6, 0, yes, 0.8, equivalent
   "gt_clu", "40,075", 0, "5,153", 60, 685.2, 57.8, 1370.0, 13.3, 1469.8, 124.4, 1649.0, 54.1, 0, yes, 0.8, equivalent
   "gt_l1b", "88,769", 20, "61,784", 54, 188.9, 48.6, 1076.6, 25.5, 894.7, 389.4, 1368.4, 167.1, 0, yes, 2.2, equivalent
   "gt_csr", "194,440", 2, "30,763", 59, 516.0, 65.5, 1212.2, 17.8, 567.9, 141.2, 1206.9, 54.3, 0, yes, 3.6, equivalent
   "gt_evb", "289,385", 8, "57,080", 77, 624.4, 91.4, 966.0, 45.4, 921.8, 225.6, 1400.2, 104.0, 0, yes, 5.2, equivalent
   "gt_bxa", "242,866", 1, "34,865", 62, 299.7, 62.6, 673.7, 16.1, 927.8, 241.2, 1401.3, 103.0, 0, yes, 4.5, equivalent
   "gt_tpg", "327,317", 0, "44,311", 43, 426.3, 42.4, 1170.3, 16.1, 421.2, 216.9, 1132.4, 87.8, 0, yes, 7.6, equivalent

The port check (``make pnr-ports`` on the fifteen layouts) passes for all 44 connections, and the local-DAQ chip outputs of ``gt_ldq`` arrive between 144.3 ps at BC and 322.2 ps at WC, within the window of -30.0 ps to 1772.8 ps that their output delays leave. The least margins are 8.4 ps early at BC on ``rin_evb_rd_data`` into ``gt_evb`` and 18.1 ps late at WC on ``csr_readout_cfg`` into ``gt_l1b`` and ``gt_evb``. The main stream reaches the taps of ``gt_ldq`` and ``gt_csr`` at 823.7 ps at WC against 911.4 ps, and the meta word and the read grant of ``gt_rin``, which cross it from ``gt_evb``, reach ``gt_evb`` at 1023.4 ps and 1140.3 ps against 1354.1 ps.

Not run
-------

``gt_top`` was not laid out as one block, so the wires between units and a common clock tree are not timed, and a unit layout leaves its outputs unloaded and its inputs without a transition time. No KLayout DRC or LVS was run on the final GDS, and no gate-level simulation was run on the routed netlists.

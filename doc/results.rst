===================================
Lagginhorn-LSU Measured Results
===================================

This document gives the measured figures of ``lgh_lsu`` behind the results
table of the README, each with the revision it was measured on. Slacks are in
ps and areas in um2.

1. Revisions
============

The RTL of this release is that of af532c0. Against a58a30a it adds the
prefetcher's training by both store pipes (8a3cba3, 0924bb3) and the
following changes: a load pipe's uncorrectable tag syndrome is logged as
uncorrectable, dispatch slots presented while ready is low allocate nothing,
an MSHR stays busy until its CompAck has been sent, loads keep one MSHR for
the SB head and atomics, the LQ tests the flush by position and applies it
after the squash pick, the SQ confirms forwarding on the page number, the
bank request takes its set and bank from an adder of its own, and DTLB misses
reach the walker without the flush compare. The constraints gained clock
uncertainty, a derate, port loading and per-corner RAM macro timing
(``syn/margins.sdc``, ``syn/config.mk``), and the layout flow repairs hold to
10 ps past the check (726757f). Later commits add a test and change documents.

The revisions are listed below with the figures measured on them.

=========  ======================  ================================================
Revision   RTL                     Figures
=========  ======================  ================================================
af532c0    This release            Lint, elaboration, unit and top-level tests, the
                                   README's target figures, whole-block synthesis
                                   with the margins (section 3)
726757f    That of af532c0         Unit layouts of section 4.2, netlist run, reset
                                   from X, top-level tests at the reduced sizes
7ff5cd2    That of af532c0         Coverage and cover points, seed sweep
38fdf93    That of af532c0 for     Unit layouts of section 4.2 without the hold
           the units laid out      repair margin
50c59cc    That of af532c0 but     Unit syntheses of section 2.1, earlier CI run
           the DTLB miss valid
8d3c42b    That of af532c0 for     Data cache run to global routing with the
           the data cache          margins (section 4.5)
05c9c7e    Not concerned           Protocol models
86a4508    Way prediction          Unit syntheses of section 2.2 and crossings of
                                   section 3.2, without the margins
285c225    Release before the      Layouts of section 4.3
           second store-address
           pipe
=========  ======================  ================================================

The proofs, mutants and clean CI run of section 6 name their own revision.
The unit syntheses and layouts give the revision of each unit in their own
tables.

2. Unit Synthesis
=================

Each unit is synthesized alone with ``make synth DESIGN=<unit>``, with every
port at the budget of ``syn/constraints.sdc`` (706 ps outside the block). The
timing after buffering is that of the netlist after ``repair_design`` for a
fanout of 16 and the library's slew and capacitance limits, with ideal clocks,
no wire delay and no path excluded. A unit whose RTL changed was synthesized
again on the revision in the last column. The platform models the RAM macro at
the typical corner alone, so its timing at both corners is that of the typical
model, derated by 1.47 at WC and 0.71 at BC (``syn/config.mk``).

2.1 With the Margins
--------------------

The units synthesized again with the clock uncertainty, derate and port
loading of ``syn/margins.sdc`` are listed in the following table.

===================  =========================  ======================  =====================  ========
Unit                 Setup buffered WC before   Setup buffered WC (ps)  Hold buffered BC (ps)  Revision
                     the timing change (ps)
===================  =========================  ======================  =====================  ========
``lgh_lq``           -88.9                      +166.7                  +14.7                  1cad727
``lgh_sq``           -73.1                      +45.4                   +14.7                  eceb9d1
``lgh_load_pipe``    +31.3                      +311.4                  +14.7                  8d3c42b
===================  =========================  ======================  =====================  ========

The second column is the slack of the unit before its timing change, measured
with the margins. The LQ tests the flush by position and
applies it after the squash pick, the SQ confirms forwarding on the page
number with the word taken from the VA registered in LT, and the load pipe
computes the bank request's set and bank with an adder of its own, so that
the worst paths of the three units moved off the flush, the forwarding
confirm and the AGU. The other units were not synthesized alone with the
margins.

2.2 Before the Margins
----------------------

The units as last synthesized without the margins are listed in the following
table.

===================  =======  ==============  ======  ===================  =============  ======================  =====================  ========
Unit                 Cells    Cells buffered  Macros  Area buffered (um2)  Setup WC (ps)  Setup buffered WC (ps)  Hold buffered BC (ps)  Revision
===================  =======  ==============  ======  ===================  =============  ======================  =====================  ========
``lgh_agu``          1,761    1,815           0       178.8                +213.0         +74.8                   +39.0                  df50bd9
``lgh_dtlb``         65,466   76,460          0       10,042.3             +110.0         +129.5                  +18.5                  62c330f
``lgh_dtlb_walk``    8,426    9,378           0       1,112.4              +165.2         +46.4                   +23.6                  443a906
``lgh_load_pipe``    31,823   33,989          0       4,377.8              +208.1         +168.3                  +18.5                  86a4508
``lgh_store_pipe``   6,243    6,764           0       808.9                +518.0         +460.4                  +20.3                  df50bd9
``lgh_lq``           247,078  277,611         0       34,899.2             -1,284.4       +22.0                   +18.5                  62c330f
``lgh_lq_wmo``       4,996    5,264           0       534.0                +434.4         +384.8                  +43.4                  039c1ca
``lgh_sq``           300,228  329,749         0       38,836.7             +75.1          +25.2                   +18.5                  86a4508
``lgh_sb``           116,420  132,129         0       16,046.2             +382.0         +406.4                  +33.3                  b17baf6
``lgh_ssp``          54,665   62,478          8       9,379.1              +138.4         +308.1                  +18.5                  62c330f
``lgh_dcache``       58,274   70,746          93      29,165.1             +593.9         +555.2                  0.0                    8d13c2d
``lgh_update_pipe``  87,193   92,317          0       11,439.9             +362.6         +294.6                  +18.5                  b17baf6
``lgh_mshr``         123,882  143,812         0       17,230.7             +287.6         +256.4                  +32.3                  b17baf6
``lgh_coh``          54,113   59,064          0       7,778.2              +415.8         +360.0                  +18.5                  435446b
``lgh_amo``          3,502    3,749           0       487.5                +616.5         +597.4                  +19.4                  b17baf6
``lgh_prefetch``     22,885   25,821          0       3,324.8              +682.8         +763.6                  +18.5                  b17baf6
``lgh_regs``         4,997    5,318           0       665.6                +919.6         +919.6                  +18.5                  86a4508
``lgh_way_pred``     49,649   56,772          0       6,630.0              +453.6         +395.5                  +45.9                  bc0665c
===================  =======  ==============  ======  ===================  =============  ======================  =====================  ========

Without the margins every unit met the clock alone after buffering. The fast path of the load
pipe adds the µtag compare in LT and the check, merge, rotate and sign
extension of the predicted word in LM. At the port budget the forwarding
answers reach the fast result flops with +1,219.0 ps (SQ) and +1,216.8 ps
(SB), the fast valid with +1,390.6 and +1,352.1 ps, and the µtags the LT
register with +1,590.6 ps. The worst path of the way predictor is its read
from the set index to the µtag outputs, 545 ps through the unit.

The worst path of ``lgh_sq`` is in the LM PA confirm, that of ``lgh_lq`` in
the flush test of the replay pick, and that of ``lgh_update_pipe`` in U1.
``lgh_lq_wmo`` is the RVWMO decision alone, with its ports at the budget of the
LQ.

3. Whole-Block Synthesis
========================

``make synth`` maps every unit instance with the stock flow in its own make
job (``SYN_CORES`` jobs at once), synthesizes the top with the units as black
boxes, joins the netlists and times the whole block with ``syn/sta.tcl``. The
figures of this section are of af532c0 with the margins of
``syn/margins.sdc``. The unit netlists took 57 minutes with four jobs beside
other runs, and the timing 18 minutes. Before buffering the inputs carry the transition of their
driving cell into unbuffered nets of high fanout, so only the figures after
buffering are meaningful.

The whole-block figures are listed below.

======================  ==============  ===============
Figure                  As synthesized  After buffering
======================  ==============  ===============
Cells                   1,275,985       1,428,273
Macros                  101             101
Worst setup WC (ps)     -138,954.5      +35.5
Flop to flop WC (ps)    -953.9          +35.5
Worst hold BC (ps)      +15.2           +4.8
======================  ==============  ===============

Without the margins the block had +56.1 ps after buffering on 86a4508, worst
from ``core_lsu_flush_i`` into the LQ squash request. With the margins the
same path failed by 103.7 ps before the LQ's flush change, and now has
+313.7 ps in the LQ. On 50c59cc the worst path (-59.4 ps) ran from
``core_lsu_flush_i`` through the flush compare of a load pipe's DTLB miss and
the walker's slot ranking into the second store pipe's grant and the SQ's
translation flops. With the miss taken from registers the SQ has +231.3 ps.

3.1 Worst Endpoints
-------------------

The worst endpoints after buffering are flop-to-flop paths from the
reservation flag of the atomics unit into the scrub queue of the update pipe,
with +35.5 ps. The worst slack into each other unit is +68.9 ps (top-level
outputs), +99.2 ps (MSHR file), +176.2 ps (store-set predictor) and more than
+230 ps elsewhere.

3.2 Unit Crossings
------------------

The crossings of this section are of 86a4508, without the margins.
A row with (port) starts at an input port or ends at an output port, and
(top) names logic of ``lgh_lsu`` itself. A dash marks a pair that has no path
before buffering. The read crossing of the way predictor (``u_wp`` to the load
pipes) and the set index into it are not among the near-critical paths that
the script follows, so they have no row.

The worst path across each unit boundary is listed below.

================  =========================  ================  =============  =======================================================  ========================================================================
Source            Destination                Synthesized (ps)  Buffered (ps)  Startpoint                                               Endpoint
================  =========================  ================  =============  =======================================================  ========================================================================
(port)            ``g_prefetch.u_prefetch``  +538.5            +457.9         ``core_lsu_flush_i[8]``                                  ``g_prefetch.u_prefetch/useful_valid_q[3]$_DFFE_PN0P_/D``
(port)            ``g_ssp.u_ssp``            +341.2            +419.8         ``core_lsu_flush_i[2]``                                  ``g_ssp.u_ssp/wait_sq_q[203]$_DFFE_PP_/D``
(port)            ``u_amo``                  +687.1            +676.3         ``core_lsu_flush_i[8]``                                  ``u_amo/state_q[3]$_DFF_PN0_/D``
(port)            ``u_coh``                  +1,291.3          +1,296.2       ``home_lsu_rspo_credit_i[0]``                            ``u_coh/u_snoop/owed_q[1]$_DFF_PN1_/D``
(port)            ``u_dc``                   +178.2            +538.2         ``core_lsu_ld_i[104]``                                   ``u_dc/g_bank[5].g_check.u_check/g_macro.g_tile[0].u_macro/raddr_in[1]``
(port)            ``u_lq``                   +816.1            +451.8         ``core_lsu_flush_i[10]``                                 ``u_lq/u_squash/lq_core_squash_valid_o$_DFF_PN0_/D``
(port)            ``u_mshr``                 +305.5            +261.0         ``core_lsu_flush_i[8]``                                  ``u_mshr/acked_q[15]$_DFFE_PN0P_/D``
(port)            ``u_regs``                 +1,015.0          +942.2         ``rst_ni``                                               ``u_regs/count_q[34]$_DFFE_PN0P_/D``
(port)            ``u_sb``                   +696.2            +674.0         ``core_lsu_flush_i[8]``                                  ``u_sb/own_state_q[0]$_DFFE_PN0P_/D``
(port)            ``u_sq``                   +151.1            +249.1         ``core_lsu_flush_i[9]``                                  ``u_sq/replay_pend_q[37]$_DFFE_PN0P_/D``
(port)            ``u_tlb``                  +597.3            +530.5         ``core_lsu_flush_i[9]``                                  ``u_tlb/u_walk/key_q[126]$_DFFE_PP_/D``
(port)            ``u_up``                   +1,079.6          +1,070.2       ``core_lsu_flush_i[8]``                                  ``u_up/u_arb/lp_scrub_q[21]$_DFF_PN0_/D``
(port)            ``u_wp``                   +367.2            +311.0         ``core_lsu_flush_i[8]``                                  ``u_wp/valid_q[457]$_DFFE_PN0P_/D``
(port)            ``g_lp[0].u_lp``           +551.9            +91.3          ``core_lsu_flush_i[9]``                                  ``u_sq/xlat_q[348]$_DFFE_PN0P_/D``
(port)            ``g_lp[1].u_lp``           +586.1            +56.1          ``core_lsu_flush_i[10]``                                 ``u_lq/u_squash/lq_core_squash_o[6]$_DFFE_PN0P_/D``
(port)            ``g_sp[0].u_sp``           +768.4            +685.8         ``core_lsu_st_i[14]``                                    ``g_sp[0].u_sp/st_q[135]$_DFFE_PP_/D``
(port)            ``g_sp[1].u_sp``           +826.1            +790.6         ``core_lsu_st_i[100]``                                   ``g_sp[1].u_sp/st_q[135]$_DFFE_PP_/D``
(top)             ``u_coh``                  \-                +209.2         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_mshr/state_q[41]$_DFFE_PN0P_/D``
(top)             ``u_lq``                   \-                +56.1          ``core_lsu_flush_i[10]``                                 ``u_lq/u_squash/lq_core_squash_o[6]$_DFFE_PN0P_/D``
(top)             ``u_mshr``                 \-                +209.2         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_mshr/state_q[41]$_DFFE_PN0P_/D``
(top)             ``u_up``                   \-                +209.2         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_mshr/state_q[41]$_DFFE_PN0P_/D``
``u_amo``         (top)                      \-                +209.2         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_mshr/state_q[41]$_DFFE_PN0P_/D``
``u_amo``         ``u_coh``                  +621.1            +503.1         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_coh/u_rspo/credit_q[4]$_DFFE_PN0P_/D``
``u_amo``         ``u_dc``                   +737.2            +750.7         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_dc/g_tag[2].u_tag/g_macro.g_tile[0].u_macro/raddr_in[5]``
``u_amo``         ``u_mshr``                 +314.9            +246.6         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_mshr/state_q[15]$_DFFE_PN0P_/D``
``u_amo``         ``u_sb``                   +777.5            +652.2         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_sb/send_q[4]$_DFFE_PN0P_/D``
``u_amo``         ``u_up``                   +385.6            +241.3         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_up/u_arb/g_scrub.u_scrub/entry_q[77]$_DFFE_PN0P_/D``
``u_coh``         (port)                     +1,550.2          +1,550.2       ``u_coh/u_rspo/coh_home_rspo_o[259]$_DFFE_PN0P_/QN``     ``lsu_home_rspo_o[259]``
``u_coh``         ``u_mshr``                 +1,465.5          +1,386.3       ``u_coh/u_wb/state_q[23]$_DFFE_PN0P_/QN``                ``u_mshr/get_credit_q[4]$_DFFE_PN0P_/D``
``u_coh``         ``u_up``                   \-                +209.2         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_mshr/state_q[41]$_DFFE_PN0P_/D``
``u_dc``          ``u_up``                   +1,141.7          +1,102.2       ``u_dc/up_tag_set_q[0]$_DFFE_PN0P_/QN``                  ``u_up/u2_look_q[175]$_DFFE_PN0P_/D``
``u_dc``          ``g_lp[0].u_lp``           +1,799.8          +1,749.8       ``u_dc/lp_set_q[1]$_DFFE_PN0P_/QN``                      ``g_lp[0].u_lp/u_ecc/lm_poison_q[2]$_DFFE_PN0P_/D``
``u_dc``          ``g_lp[1].u_lp``           +1,806.3          +1,752.9       ``u_dc/lp_set_q[7]$_DFFE_PN0P_/QN``                      ``g_lp[1].u_lp/u_ecc/lm_poison_q[6]$_DFFE_PN0P_/D``
``u_lq``          (port)                     +1,373.9          +1,380.2       ``u_lq/tail_q[3]$_DFF_PN0_/QN``                          ``lsu_core_disp_lq_o[3]``
``u_mshr``        ``u_coh``                  +1,399.6          +1,420.3       ``u_mshr/get_credit_q[1]$_DFFE_PN0P_/QN``                ``u_coh/coh_home_req_o[27]$_DFFE_PN0P_/D``
``u_mshr``        ``u_lq``                   +1,727.6          +1,701.5       ``u_mshr/state_q[17]$_DFFE_PN0P_/QN``                    ``u_lq/u_wake/recent_q[35]$_DFF_PN0_/D``
``u_mshr``        ``g_lp[0].u_lp``           +889.8            +857.2         ``u_mshr/state_q[2]$_DFFE_PN0P_/QN``                     ``g_lp[0].u_lp/u_lw/lp_lq_wb_le_o[264]$_DFFE_PN0P_/D``
``u_regs``        (port)                     +1,502.3          +1,502.4       ``u_regs/regs_ctrl_o[3]$_DFFE_PN1P_/QN``                 ``lsu_irq_error_o``
``u_sb``          ``g_prefetch.u_prefetch``  +266.1            +329.5         ``u_sb/tail_q[2]$_DFFE_PN0P_/QN``                        ``g_prefetch.u_prefetch/stream_q[764]$_DFF_PN0_/D``
``u_sb``          ``u_amo``                  +1,319.3          +1,295.0       ``u_sb/tail_q[1]$_DFFE_PN0P_/QN``                        ``u_amo/result_q[10]$_DFFE_PN0P_/D``
``u_sb``          ``u_dc``                   +579.1            +756.9         ``u_sb/tail_q[2]$_DFFE_PN0P_/QN``                        ``u_dc/up_tag_set_q[1]$_DFFE_PN0P_/D``
``u_sb``          ``u_lq``                   +1,496.8          +1,499.8       ``u_sb/tail_q[1]$_DFFE_PN0P_/QN``                        ``u_lq/u_wake/walk_last_xlat_q[55]$_DFFE_PN0P_/D``
``u_sb``          ``u_sq``                   +793.1            +692.5         ``u_sb/tail_q[1]$_DFFE_PN0P_/QN``                        ``u_sq/u_head_copy/head_entry_o[255]$_DFFE_PN0P_/D``
``u_sb``          ``u_tlb``                  +1,178.6          +1,153.3       ``u_sb/tail_q[1]$_DFFE_PN0P_/QN``                        ``u_tlb/entry_q[2842]$_DFFE_PP_/D``
``u_sb``          ``u_up``                   +527.8            +452.7         ``u_sb/head_q[1]$_DFFE_PN0P_/QN``                        ``u_up/u2_look_q[114]$_DFFE_PN0P_/D``
``u_sb``          ``g_lp[0].u_lp``           +1,710.5          +1,470.1       ``u_sb/lt_word_q[0]$_DFFE_PP_/Q``                        ``g_lp[0].u_lp/u_fast/fast_result_o[73]$_DFFE_PN0P_/D``
``u_sb``          ``g_lp[1].u_lp``           +1,419.1          +1,299.5       ``u_sb/lt_word_q[3]$_DFFE_PP_/Q``                        ``g_lp[1].u_lp/u_fast/fast_result_o[128]$_DFFE_PN0P_/D``
``u_sq``          (port)                     +1,385.7          +1,423.1       ``u_sq/sq_disp_pos_o[5]$_DFF_PN0_/QN``                   ``lsu_core_disp_sq_o[5]``
``u_sq``          ``u_sb``                   +1,275.7          +1,293.4       ``u_sq/u_head_copy/head_entry_o[216]$_DFFE_PN0P_/QN``    ``u_sb/data_q[7440]$_DFFE_PP_/D``
``u_sq``          ``g_lp[0].u_lp``           +1,393.5          +1,335.1       ``u_sq/g_fwd[0].u_fwd/sel_idx_lm_q[6]$_DFFE_PN0P_/QN``   ``g_lp[0].u_lp/u_fast/fast_result_o[128]$_DFFE_PN0P_/D``
``u_sq``          ``g_lp[1].u_lp``           +1,418.9          +1,596.2       ``u_sq/g_fwd[1].u_fwd/sel_idx_lm_q[42]$_DFFE_PN0P_/QN``  ``g_lp[1].u_lp/lw_sq_q[74]$_DFFE_PN0P_/D``
``u_tlb``         (port)                     +702.8            +739.1         ``u_tlb/u_walk/next_q[1]$_DFFE_PN0P_/QN``                ``lsu_ptw_req_o[10]``
``u_tlb``         ``u_lq``                   +1,893.2          +1,853.0       ``u_tlb/u_walk/wake_valid_q$_DFF_PN0_/QN``               ``u_lq/u_wake/walk_last_xlat_q[53]$_DFFE_PN0P_/D``
``u_tlb``         ``g_lp[0].u_lp``           +1,851.9          +1,768.0       ``u_tlb/ctx_q[20]$_DFF_PN0_/QN``                         ``g_lp[0].u_lp/lm_ctl[214]$_DFFE_PN0P_/D``
``u_tlb``         ``g_lp[1].u_lp``           +1,851.9          +1,768.0       ``u_tlb/ctx_q[20]$_DFF_PN0_/QN``                         ``g_lp[1].u_lp/lm_ctl[214]$_DFFE_PN0P_/D``
``u_tlb``         ``g_sp[1].u_sp``           \-                +91.3          ``core_lsu_flush_i[9]``                                  ``u_sq/xlat_q[348]$_DFFE_PN0P_/D``
``u_up``          (top)                      \-                +209.2         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_mshr/state_q[41]$_DFFE_PN0P_/D``
``u_up``          ``u_coh``                  +1,449.9          +209.2         ``u_amo/resv_valid_q$_DFFE_PN0P_/QN``                    ``u_mshr/state_q[41]$_DFFE_PN0P_/D``
``u_up``          ``u_dc``                   +613.1            +574.4         ``u_up/u_check/u3_o[923]$_DFFE_PN0P_/QN``                ``u_dc/bank_wr_q[600]$_DFFE_PN0P_/D``
``u_up``          ``u_mshr``                 +1,524.7          +1,523.4       ``u_up/u_resp/up_mshr_fill_upd_u4_o[617]$_DFF_PN0_/QN``  ``u_mshr/fill_q[1776]$_DFFE_PP_/D``
``u_up``          ``u_regs``                 +1,765.9          +1,748.3       ``u_up/u_resp/up_regs_event_u4_o[72]$_DFF_PN0_/QN``      ``u_regs/err_addr_q[51]$_DFFE_PN0P_/D``
``u_up``          ``u_sb``                   +1,726.0          +1,693.2       ``u_up/stage_busy[1]$_DFF_PN0_/QN``                      ``u_sb/upgrade_q$_DFFE_PN0P_/D``
``g_lp[0].u_lp``  (port)                     +1,357.7          +1,322.9       ``g_lp[0].u_lp/u_lw/result_valid_q$_DFF_PN0_/QN``        ``lsu_core_ld_result_o[64]``
``g_lp[0].u_lp``  ``u_dc``                   +792.2            +736.9         ``g_lp[0].u_lp/lm_pa_q[32]$_DFFE_PN0P_/QN``              ``u_dc/plru_q[130]$_DFFE_PN0P_/D``
``g_lp[0].u_lp``  ``u_sb``                   +1,319.1          +1,355.5       ``g_lp[0].u_lp/lp_fwd_lt_o[8]$_DFFE_PN0P_/QN``           ``u_sb/lt_select_q[37]$_DFFE_PP_/D``
``g_lp[0].u_lp``  ``u_sq``                   +1,012.5          +965.8         ``g_lp[0].u_lp/lp_fwd_lt_o[23]$_DFFE_PN0P_/QN``          ``u_sq/g_fwd[0].u_fwd/sel_idx_lm_q[19]$_DFFE_PN0P_/D``
``g_lp[0].u_lp``  ``u_tlb``                  \-                +91.3          ``core_lsu_flush_i[9]``                                  ``u_sq/xlat_q[348]$_DFFE_PN0P_/D``
``g_lp[1].u_lp``  (port)                     +1,357.7          +1,322.9       ``g_lp[1].u_lp/u_lw/result_valid_q$_DFF_PN0_/QN``        ``lsu_core_ld_result_o[212]``
``g_lp[1].u_lp``  (top)                      \-                +56.1          ``core_lsu_flush_i[10]``                                 ``u_lq/u_squash/lq_core_squash_o[6]$_DFFE_PN0P_/D``
``g_lp[1].u_lp``  ``u_dc``                   +761.3            +718.6         ``g_lp[1].u_lp/lm_pa_q[32]$_DFFE_PN0P_/QN``              ``u_dc/plru_q[220]$_DFFE_PN0P_/D``
``g_lp[1].u_lp``  ``u_sb``                   +1,344.4          +1,370.4       ``g_lp[1].u_lp/lp_fwd_lt_o[8]$_DFFE_PN0P_/QN``           ``u_sb/lt_select_q[244]$_DFFE_PP_/D``
``g_lp[1].u_lp``  ``u_sq``                   +1,005.2          +989.3         ``g_lp[1].u_lp/lp_fwd_lt_o[8]$_DFFE_PN0P_/QN``           ``u_sq/g_fwd[1].u_fwd/sel_idx_lm_q[46]$_DFFE_PN0P_/D``
``g_sp[0].u_sp``  (port)                     +1,541.2          +1,544.9       ``g_sp[0].u_sp/sp_core_done_o[69]$_DFFE_PP_/Q``          ``lsu_core_st_done_o[69]``
``g_sp[1].u_sp``  (port)                     +1,541.2          +1,544.9       ``g_sp[1].u_sp/sp_core_done_o[69]$_DFFE_PP_/Q``          ``lsu_core_st_done_o[153]``
``g_sp[1].u_sp``  ``u_sq``                   \-                +91.3          ``core_lsu_flush_i[9]``                                  ``u_sq/xlat_q[348]$_DFFE_PN0P_/D``
================  =========================  ================  =============  =======================================================  ========================================================================

4. Layout
=========

4.1 Method
----------

The whole block is far past the 40,000 cells that route on one of these
machines, so layout runs unit by unit with ``make pnr DESIGN=<unit>`` from the
configuration and SDC in ``syn/``, with the parameters of the unit's first
instance in the default build. A unit past about 40,000 cells whose size
follows the queue sizes is laid out at the reduced sizes of ``SIZES=reduced``
(Lagginhorn-LSU Interface Specification, section 1.1). The LQ and SQ keep
about 58,000 cells there, so they are laid out at 8 and 6 entries by adding
``SIZE_DEFINES="LGH_LQ_N=8 LGH_SQ_N=6 LGH_SB_N=4 LGH_MSHR_N=4 LGH_WB_N=2 LGH_TLB_N=16"``
to the command.

The figures are read from the routed design by ``syn/pnr_check.tcl``, with
extracted parasitics and propagated clocks. Cells are counted after routing
without tap and fill cells, and utilization includes the tap cells. Detailed
routing took 10 to 45 minutes a unit with two or three threads, two or three
layouts at a time.

4.2 Routed Units With the Margins
---------------------------------

The units laid out with the clock uncertainty, derate, port loading and
per-corner RAM macro timing of ``syn/margins.sdc`` and ``syn/config.mk`` are
listed in the following table. Each has every net routed and no DRC
violation after routing. The hold slack is given at both corners, because
the hold uncertainty applies at both.

==========================  ==========  ======  ===============  ===========  =============  ============  ============  ========
Unit                        Sizes       Cells   Core area (um2)  Utilization  Setup WC (ps)  Hold BC (ps)  Hold WC (ps)  Revision
==========================  ==========  ======  ===============  ===========  =============  ============  ============  ========
``lgh_agu``                 full        2,811   496.2            56.5%        +95.1          +25.6         +31.8         726757f
``lgh_amo``                 full        5,002   1,161.0          51.7%        +339.5         +17.7         +11.2         38fdf93
``lgh_regs``                full        5,943   1,515.9          46.5%        +653.7         +18.8         +6.3          726757f
``lgh_lq_wmo``              full        6,095   1,243.4          48.9%        +189.9         +77.7         +137.8        38fdf93
``lgh_store_pipe``          full        6,752   1,927.4          44.7%        +293.3         +25.6         +31.8         726757f
``lgh_dtlb_walk``           full        10,680  2,789.1          44.0%        +108.8         +25.6         +35.0         38fdf93
``lgh_update_pipe_exec``    reduced     14,029  2,242.8          58.2%        -11.5          +25.6         +31.8         726757f
``lgh_update_pipe_arb``     reduced     15,603  2,924.7          60.1%        +156.8         +16.8         +48.7         726757f
``lgh_update_pipe_lookup``  reduced     20,560  4,677.3          48.0%        +17.6          +67.6         +116.0        726757f
``lgh_way_pred``            32 sets     23,021  6,929.1          41.2%        +317.0         +28.9         +42.6         38fdf93
``lgh_update_pipe_check``   reduced     24,450  5,053.9          56.7%        +277.9         +32.0         +45.6         726757f
``lgh_prefetch``            full        27,887  8,093.5          43.7%        +671.8         +23.8         +39.3         38fdf93
``lgh_dtlb``                TLB 16      31,228  9,197.6          43.7%        +127.8         +25.6         +56.2         38fdf93
``lgh_sb``                  SB 4        32,136  9,574.2          43.3%        +166.9         +28.0         +70.7         38fdf93
``lgh_coh``                 WB 2        37,499  9,685.5          50.4%        +167.6         +15.5         +46.9         726757f
``lgh_mshr``                MSHR 4      37,516  9,322.3          47.1%        +174.8         +24.9         +54.1         726757f
``lgh_lq``                  LQ 8        38,834  10,665.7         45.5%        +92.4          +20.0         +55.5         726757f
``lgh_load_pipe``           full        43,046  9,521.5          53.5%        +84.4          +24.7         +60.4         726757f
``lgh_sq``                  SQ 6, LQ 8  61,637  15,452.5         45.3%        +139.8         +24.1         +53.8         726757f
==========================  ==========  ======  ===============  ===========  =============  ============  ============  ========

The layouts of 726757f ran with the hold repair margin of 10 ps
(``HOLD_SLACK_MARGIN`` in ``syn/config.mk``) and those of 38fdf93 without it.
The units of 38fdf93 in the table have the same RTL as this release, because
none of their files changed after it except the package, which gained a
function that they do not call. On 38fdf93 and without the hold repair margin,
``lgh_regs`` missed hold at the slow corner by 2.1 ps from ``regs_req_i`` into
a CONTROL flop, after the last repair at global routing had left it positive.
Every unit of the table meets setup and hold at both corners except
``lgh_update_pipe_exec`` (section 4.4). A layout took 3 to 72 minutes with two
or four threads, two at a time. The SQ peaked at 17.2 GB, and the LQ, load
pipe, MSHR file and coherence controller at 10.5 to 11.9 GB.

4.3 Routed Units Before the Margins
-----------------------------------

The routed units without the margins are listed in the following table. Each
has every net routed and no DRC violation after routing.

==========================  ============  ======  ======  ===============  ===========  =============  ============  ========
Unit                        Sizes         Cells   Macros  Core area (um2)  Utilization  Setup WC (ps)  Hold BC (ps)  Revision
==========================  ============  ======  ======  ===============  ===========  =============  ============  ========
``lgh_agu``                 full          2,041   0       459.6            47.1%        +112.9         +30.0         75eb053
``lgh_amo``                 full          4,918   0       1,161.0          51.2%        +439.6         +21.3         75eb053
``lgh_regs``                full          5,569   0       1,414.6          46.2%        +734.7         +20.2         75eb053+
``lgh_lq_wmo``              full          6,051   0       1,243.4          48.6%        +248.1         +102.2        75eb053+
``lgh_store_pipe``          full          6,585   0       1,970.3          43.6%        +417.0         +30.0         75eb053+
``lgh_dtlb_walk``           full          8,751   0       2,476.2          42.8%        +130.5         +29.2         75eb053+
``lgh_prefetch``            full          23,610  0       6,974.1          43.3%        +764.6         +30.3         75eb053+
``lgh_load_pipe``           full          30,733  0       7,427.7          50.4%        +234.3         +25.2         285c225
``lgh_sb``                  SB 4          29,883  0       9,207.9          42.6%        +267.5         +34.3         285c225
``lgh_dtlb``                TLB 16        28,079  0       8,742.4          42.5%        +174.5         +42.1         285c225
``lgh_lq``                  LQ 8          32,469  0       9,265.0          44.3%        +150.5         +30.4         285c225
``lgh_sq``                  SQ 6, LQ 8    38,232  0       10,158.8         45.0%        +164.4         +36.8         285c225
``lgh_mshr``                MSHR 4        36,935  0       9,463.6          45.3%        +306.6         +27.0         285c225
``lgh_coh``                 WB 2          36,204  0       9,680.2          49.1%        +199.2         +30.0         285c225
``lgh_ssp``                 LQ 16, SQ 12  22,080  8       10,560.0         42.7%        +315.5         +16.4         285c225
``lgh_update_pipe_arb``     reduced       14,825  0       2,924.7          56.5%        +213.4         +22.0         285c225
``lgh_update_pipe_check``   reduced       23,686  0       5,169.7          53.7%        +391.0         +27.0         285c225
``lgh_update_pipe_resp``    reduced       17,318  0       3,483.6          61.4%        +1,209.4       +27.5         285c225
``lgh_update_pipe_lookup``  reduced       19,278  0       4,490.9          47.0%        +110.1         +81.8         285c225
``lgh_update_pipe_exec``    reduced       13,807  0       2,237.7          57.1%        +122.7         +30.0         285c225
==========================  ============  ======  ======  ===============  ===========  =============  ============  ========

These layouts were run on the release before the second store-address pipe.
A revision marked 75eb053+ is 75eb053 with part of the reduced-size changes of
285c225, and at the full sizes the RTL of the three revisions gives the same
logic. The layout of the coherence controller resumed from the clock tree of a
run started earlier on the same RTL.

The SQ, LQ, SB, DTLB, predictor and load pipe changed for the second
store-address pipe. The load pipe, MSHR file, SB, SQ head, prefetcher, atomics
unit, registers and update pipe changed for way prediction, which also adds
the way predictor. Every one of them except the predictor was laid out again
with the margins (section 4.2). The second store pipe instance is the same
module as the first.

4.4 Units Missing the Margins
-----------------------------

The units without a layout that meets the margins are listed in the
following table. Their layouts before the margins are those of section 4.3.

===========================  ===============  =========================  ==============================
Unit                         Sizes            Furthest step              Best figure
===========================  ===============  =========================  ==============================
``lgh_dcache``               full, 93 macros  Global routing, with the   -69.0 ps WC setup and +0.2 ps
                                              port arrivals of the       BC hold after global routing
                                              block (8d3c42b)
``lgh_update_pipe_resp``     reduced          Clock tree synthesis       Hold repair stopped at its
                                                                         buffer limit after 3,072
                                                                         buffers with -70.9 ps, from
                                                                         -126.7 ps
``lgh_update_pipe_exec``     reduced          Detailed routing, every    -11.5 ps WC setup from
                                              net routed, no DRC         ``u3_check_i`` to
                                              violation                  ``up_dc_wr_u3_o``, port to port
``lgh_ssp``                  LQ 16, SQ 12     Not run with the margins   +315.5 ps WC setup before the
                                                                         margins, on 285c225
===========================  ===============  =========================  ==============================

The hold paths of ``lgh_update_pipe_resp`` run from its input ports, at the
minimum input delay of 50 ps, through one buffer into flops that the clock
tree reaches 216 ps after the clock port at the slow corner. The stage
module takes about 700 bits from the stage before it straight into flops, so
about 2,100 endpoints need hold buffers. Its layout before the margins
(section 4.3) repaired them with +27.5 ps. In the block the launching flops
sit on the same clock tree, so the port budget overstates this hold
requirement, but the budget was kept as the specification gives it.

The worst path of ``lgh_update_pipe_exec`` is the U3 write into the data
cache, which the unit alone times from the 706 ps input budget to the 706 ps
output budget, and whose port buffer was sized up as a hold buffer. It is the
same crossing as the data cache's worst path. ``lgh_ssp`` was not laid out
again for want of time. Its only layout (section 4.3) is of 285c225, before
the predictor changed for the second store-address pipe.

The update pipe's own logic between its stage modules (7,448 cells) is in no
layout (section 4.6).

4.5 Data Cache Runs
-------------------

The RTL of the data cache has not changed since 8d13c2d, and it has had three
layout runs. The stock flow builds the RAM macros a clock tree of their own
that stops after three levels, with leaf nets up to 100 um long, and clocks
them up to 525 ps after the flops. The third run places the macro clock pins
in the flop tree in small clusters, with a core at 30% utilization, 3 um
halos, placement density 0.45, routing up to M9 and port delays referred to
the clock at a flop of the unit (``syn/lgh_dcache.sdc``).

The figures of the third run are listed below. It placed 74,578 cells.

=================================================  ===============================
Figure                                             Value
=================================================  ===============================
Clock arrival at the flops                         638 to 757 ps
Clock arrival at the macros                        699 to 805 ps
Clock skew                                         166 ps, against 748 ps in an
                                                   earlier run
Global routing                                     No overflow
Setup WC after global routing                      +10.3 ps
Hold BC after global routing                       +0.06 ps
Setup WC with parasitics estimated from placement  -81.8 ps, from
                                                   ``lp_dc_req_la_i`` through a
                                                   hold buffer to a RAM read
                                                   enable
Memory in detailed routing                         21.3 GB at 10% of its first
                                                   pass
=================================================  ===============================

Detailed routing needed more than the 23 GB of the machine and was stopped.
The input-to-RAM read-enable paths cross the 304 um die and keep only a few ps
of setup margin.

The fourth run (``make pnr-grt DESIGN=lgh_dcache``, on 8d3c42b) gives every
port the arrival or required time that it has in the block
(``syn/lgh_dcache.sdc``), adds the margins and stops after global routing,
where it reports the timing with parasitics estimated from placement and
from global routing. The bank request of the load pipe comes from an adder
of its own, and the banks are read without waiting for the grant. Its
figures are listed below.

=================================================  ===============================
Figure                                             Value
=================================================  ===============================
Standard cells placed                              73,359
Setup WC after global routing                      -69.0 ps, from ``up_dc_wr_u3_i``
                                                   to the registered bank write
Setup WC through ``lp_dc_req_la_i``                -4.5 ps after global routing,
                                                   -46.1 ps from placement
Setup WC into ``dc_lp_gnt_la_o``                   -4.5 ps after global routing
Hold BC after global routing                       +0.2 ps
Hold BC with parasitics estimated from placement   -19.6 ps
=================================================  ===============================

The chain from the issue port through the AGU into the macros therefore
misses 425 MHz by a few ps after global routing, and the update pipe's write
into the registered bank write by 69.0 ps. Detailed routing was not run.

4.6 Update Pipe
---------------

The update pipe keeps 67,257 cells at the reduced sizes, so its five stage
modules are laid out one by one (``DESIGN=lgh_update_pipe_arb`` and so on,
with ``PNR_PARAMS="ECC_EN 1"`` where the module has the parameter). The pins
of the modules are placed one track apart, because four of them have more
port bits than pin slots at the default spacing. The update pipe's own 7,448
cells of stage registers and selects between the modules are in no layout.

5. Top-Level Tests
==================

The figures of this section were measured with ``make test-top`` on 86a4508.
The README gives the figures of the targets again as measured on af532c0.

5.1 Throughput
--------------

The throughput figures are listed below. A dash marks a figure that does not
apply to the build.

======================================  =======  =======  ==============================
Figure                                  Default  Minimal  Test
======================================  =======  =======  ==============================
Loads returned in 3 cycles              2,812    2,810    ``measure_throughput``
Loads returned in 4 cycles              1        0        ``measure_throughput``
Loads returned later, after replays     187      190      ``measure_throughput``
WP_SLOW                                 0        0        ``measure_throughput``
Loads per cycle                         1.77     1.78     ``measure_throughput``
Loads per cycle with the fast path off  1.78     1.74     ``measure_throughput_wp_off``
Stores per cycle                        1.975    0.972    ``measure_store_throughput``
Cycles with two store issues            1,058    \-       ``measure_store_throughput``
======================================  =======  =======  ==============================

With the fast path off (CONTROL bit 4, review row V3) every hit takes 4 cycles
and is counted in WP_SLOW. The store figure covers 2,048 stores from the first
issue to the last drain. The minimal build has one store-address pipe, and its
SQ hands one store a cycle to the SB.

5.2 Snoop Latency
-----------------

During the paired store stream (review row S2) the snoops to the stream's
lines and to other lines are answered within 11 cycles (``stream_snoops``).
With an LR reservation holding a line they are answered within 40 cycles, 43
in the minimal build (``stream_snoops_lr``), which is the worst of the
top-level tests.

5.3 AMOCAS Latency
------------------

The latency of an AMOCAS from its commit to the last completion of its group
is listed below in cycles, with an AMO for comparison. The figures are of both
builds (``measure_amocas``, seed 1).

===================================  ========  =====  ===============
Line                                 B to D    Q      AMO of any size
===================================  ========  =====  ===============
In M                                 11        15     9
Miss, home answering in 10 cycles    42 to 43  46     40
===================================  ========  =====  ===============

5.4 RVWMO Squashes
------------------

The squashes of the contended 4-hart run of ``wmo_squash_count`` (seed 1)
are listed below.

=======  ========  ==========
Build    TSO mode  RVWMO mode
=======  ========  ==========
Default  4,996     4,802
Minimal  6,126     5,616
=======  ========  ==========

5.5 Store-Set Loops
-------------------

The squashes of the store-set loops with the predictor on and off are listed
below.

=================  ================================  ==  ===
Test               Iterations in flight              On  Off
=================  ================================  ==  ===
``ssp_loop``       1                                 1   32
``ssp_loop_deep``  4, store addresses out of order   1   47
=================  ================================  ==  ===

5.6 Reduced Sizes
-----------------

At the reduced sizes on 726757f, 164 of 171 tests pass in the default build
and 152 of 156 in the minimal build. The failing tests are listed below with
what they measure. Each of them passes at the full sizes on the same
revision.

==============================  ========  ==========================================
Test                            Builds    Figure at the reduced sizes
==============================  ========  ==========================================
``measure_throughput``          Both      1.31 loads per cycle (1.32 minimal)
``measure_throughput_wp_off``   Both      1.22 loads per cycle (1.23 minimal)
``measure_store_throughput``    Default   1.487 stores per cycle
``pf_streams``                  Default   639 demand misses against 640
``pf_fence_probes``             Both      2 GetM open behind the FENCE
``pf_store_pipes``              Default   4 of 183 lines requested ahead
``sp2_replay_beside_pipe1``     Default   0 of 9 walker answers in the pipe 1
                                          stream
``pf_taken_lines``              Minimal   No probed line taken by the other hart
==============================  ========  ==========================================

6. Verification Runs
====================

6.1 Seed Sweep
--------------

Seeds 1 to 20 of all 18 random tests ran on both builds on 7ff5cd2, 720 runs
in all, and every run passed. The sweep took 67 minutes with two jobs beside
layouts and other runs. The random tests run through synonyms, reused ASIDs
and contended lines by design.

The figures of the sweep are listed below.

=====================================================  =========  =========
Figure                                                 Default    Minimal
=====================================================  =========  =========
Load results                                           6,185,234  5,101,353
Share of the load results counted in WP_SLOW           8.37%      8.17%
Worst snoop latency (cycles)                           43         35
=====================================================  =========  =========

The worst snoop latency is that of ``wmo_atomics`` seed 20 in the default
build and ``tso_atomics`` seed 1 in the minimal build. The minimal build's
share counts 320 runs, because its ECC tests print no slow-hit figure. The
sweep of d10a263 (seeds 1 to 40, way prediction) had 41 cycles worst on each
build.

6.2 Coverage
------------

The coverage of 7ff5cd2 is listed below. No line or branch is excluded.

============  ========  ========
Figure        Default   Minimal
============  ========  ========
Lines         98.7%     97.8%
Branches      99.0%     98.5%
Cover points  86 of 86  83 of 83
============  ========  ========

The three cover points of two store pipes are marked unbuilt for the minimal
build in ``dv/cov/exclusions.txt``. Most lines and branches left are logic of
an option that the build has (the way hit without ECC in the default build)
or lacks (store-set waits and ECC parks in the minimal build). The
access-fault cause of a walked load on a store pipe is not hit in either
build. The run took 30 minutes with three jobs beside layouts and the seed
sweep.

6.3 Proofs
----------

The proofs of the clean CI run of a14b2ba are listed below. All eight pass.

===================  ===========================================================  ===========
Job                  Property                                                     Engine
===================  ===========================================================  ===========
``lgh_sb``           Store-buffer order, with pairs of stores written as one      k-induction
                     entry
``lgh_coh_snoop``    Snoop-buffer credits                                         PDR
``lgh_coh_rspo``     Response credits                                             k-induction
``lgh_mshr``         MSHR file                                                    k-induction
``lgh_lq``           LQ squash marks, with the search ports of both store pipes   k-induction
                     and the RVWMO marks
``lgh_update_pipe``  Set interlock and snoop wait of the update pipe              k-induction
``lgh_lq_wmo``       RVWMO decision at 8 LQ and 6 SQ entries                      k-induction
``lgh_way_pred``     Uniqueness of the µtags at 4 sets, with free installs and    k-induction
                     corrections
===================  ===========================================================  ===========

The LQ proof took 491 s of clock time beside a unit layout. Each job also has
a cover task that must reach every cover statement of its harness (the
activity the proof is about), so an assumption that rules the activity out
fails the job. With the clearing of equal hashes removed from a copy of the
way predictor, its proof fails.

6.4 Mutants
-----------

The mutant table of a14b2ba has 98 enabled rows. Of these, 94 are killed, m018 and m074
are waived with their reasons in the table, and m026 and m088 are proved
equivalent by eqy. Twelve rows (m092 to m103) were drawn from the lines added
or changed for way prediction with
``make mutants-draw MUTANT_COUNT=12 MUTANT_SINCE=5384d84``, five in the load
pipe, four in the way predictor and one each in the registers, the SB and the
update pipe. Every one is killed, and the rows of the way predictor run in CI.
Ten of the twelve build a whole top-level model, which took from 49 s to 8.6
minutes each, depending on the compiler cache.

Mutant m095, on the sign bit of the fast path, survives
``measure_load_to_use``, whose loads are 8 bytes wide, and is killed by
``basic``. On a58a30a m026 follows
its moved line in the update pipe and is proved equivalent again, and m010,
m056, m092 and m099 are killed.

6.5 Protocol Models
-------------------

``make model`` passed on 86a4508 in 6.9 minutes with two jobs beside other
runs. Every model ran without error, and every broken variant failed with its
own error. The models are listed below.

==================  ==============================  =========  =========
Model               Contents                        States     Time
==================  ==============================  =========  =========
``lgh_msg``         Messages                        703,244    109 s
``lgh_msg_lost``    Messages with a lost way        52,330     6 s
``lgh_pipe``        Update pipeline                 493,721    317 s
``lgh_pipe_scrub``  Update pipeline with scrubs     624,349    106 s
``lgh_wmo``         Squashes of RVWMO mode          1,271,500  60 s
``lgh_cas``         AMOCAS groups                   63,882     1 s
``lgh_pair``        Paired departures               107,552    12 s
``lgh_fast``        Commit window of a 3-cycle      6,583      below 1 s
                    result
==================  ==============================  =========  =========

The pipeline model ran at a load average of about 12. The fast-path model
hits every cover, and its broken variant (a commit one cycle after the result
and a marked load on the fast path) fails on the broadcast rule in 834 states.

6.6 Netlist and Reset
---------------------

The tests ``basic`` and ``tso_random_2`` (seed 1) pass on the whole block of
726757f synthesized as one netlist at the reduced sizes, with each unit
verilated on its own, and give the same cycle counts as the RTL at those
sizes (630 and 18,863). The checkers bind to RTL internals and do not run on
the netlist, so the verdict is the testbench's own, with the reference model.
The netlist took 4.5 minutes to synthesize and the run 60 minutes, nearly all
of it in the hierarchical Verilator build.

The same netlist in Icarus has all reset flops and every output known while
reset is held, and no control output of ``lgh_lsu`` unknown in the 16 cycles
after it, over 29,489 flops. In those cycles, reset flops that load from RAM
rows or from flops without reset read unknown data (10,400 flop-cycles, for
example the prefetcher's access history), and 544 checks of control outputs
of units inside the netlist are unknown (for example the flags of the ECC
decoders on unwritten RAM rows). Their valid bits stay known.

6.7 Clean CI Run
----------------

A clean clone of a14b2ba with an empty HOME took 29.4 minutes on eight cores,
beside one unit layout. The stages are listed below.

=====================================  =============================================
Stage                                  Result
=====================================  =============================================
Lint and elaboration                   Pass
Reference-model self-test, unit tests  Pass
Proofs with their cover tasks          8 of 8
Top-level test jobs                    331 of 331 (173 and 158)
Equivalence proofs                     m026 and m088 equivalent
Mutant rows                            98, with 94 killed, 2 waived and 2 equivalent
=====================================  =============================================

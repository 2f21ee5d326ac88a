Design of the engine
====================

Aquileia-MBIST is built from one shared part and one channel engine per
channel. The shared part contains the test access port, the APB4 slave, the
register file, the program store and checker, the channel dispatcher and the
repair and fuse interface. Each channel engine contains the microcode
sequencer, the topological address generator, the data background generator,
the operation FIFO, the command scheduler, the response comparator, the fail
logger and the redundancy analyzer. Types and build parameters come from
``aq_pkg``. The two builds differ only in that package, which is selected by
the ``AQ_BUILD_SMALL`` define in the file list of the build.

.. code-block:: text

     TCK domain          clk domain
   +---------+   +------------------------------------------------------+
   | aq_tap  |<->| aq_regs <-> aq_apb <-> APB4                          |
   +---------+   |   |  |  \                                              |
                 |   |  |   aq_repair <-> soft-repair chains, fuse macro   |
                 |   |  aq_prog_store <- aq_prog_check                    |
                 |   |        | fetch                                     |
                 |  aq_disp --+------------------------------+           |
                 |   | start, abort, advance enable           |           |
                 |  aq_chan x CHANNELS                        |           |
                 |   aq_seq -> aq_agen -> aq_dgen -> op FIFO -> aq_sched <-> array port
                 |                                   aq_cmp <- read return |
                 |                                   aq_log, aq_ra         |
                 +------------------------------------------------------+

Operation path
--------------

Inside a channel the stages pass valid/ready streams, and a transfer
takes place in a cycle in which both valid and ready are high. The
sequencer loads an element (header and extension words) into its operation
buffer and hands the sweep descriptor (``sweep_t``) to the address
generator. The address generator returns one address token
(``addr_tok_t``) per cycle, and the sequencer turns each token into the
operations of the element, one operation (``gen_op_t``) per cycle, with
repeats expanded. The data generator adds the write or expected codeword,
check bits included, and pushes a ``chan_op_t`` into the 16-entry
operation FIFO in front of the scheduler. Pauses (``OPK_PAUSE``) and the
end marker (``OPK_END``, emitted once) travel in the same stream, and the
scheduler sees them in program order.

Unit boundaries
---------------

The port lists below are the contract between units. Inputs carry the
``i_`` prefix and outputs ``o_``, and each unit has ``clk`` and a
synchronous active-low ``rst_n``. If you add a port to a unit, change this
section first.

Channel units
~~~~~~~~~~~~~

.. code-block:: systemverilog

   module aq_seq (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_start,                 // begin at pc 0, clears all state
     input  logic i_abort,                 // stop at the next operation boundary
     input  logic [BOUND_W-1:0] i_bound,   // bound from the checker
     input  logic i_adv_en,                // lockstep advance enable, 1 in independent mode
     output logic o_fetch_req,
     output logic [PC_W-1:0] o_fetch_pc,
     input  logic i_fetch_gnt,             // request accepted this cycle
     input  logic i_fetch_valid,           // one per grant, in grant order
     input  logic [INSN_W-1:0] i_fetch_insn,
     output logic o_sweep_valid,
     input  logic i_sweep_ready,
     output sweep_t o_sweep,
     input  logic i_tok_valid,
     output logic o_tok_ready,
     input  addr_tok_t i_tok,
     output logic o_agen_flush,            // drop the current sweep on abort
     output logic o_op_valid,
     input  logic i_op_ready,
     output gen_op_t o_op,
     input  logic i_reread_issued,         // counts into the step counter
     output logic o_running,               // from start until OPK_END is emitted or abort
     output logic o_ended,                 // OPK_END emitted (level, until next start)
     output logic o_bound_err,             // step count passed i_bound (level)
     output logic [BOUND_W-1:0] o_steps
   );

   module aq_agen (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_flush,
     input  logic i_sweep_valid,
     output logic o_sweep_ready,           // a new sweep is taken after the last token
     input  sweep_t i_sweep,
     output logic o_tok_valid,
     input  logic i_tok_ready,
     output addr_tok_t o_tok               // events.sweep_last marks the last token
   );

   module aq_dgen (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_flush,
     input  logic i_op_valid,
     output logic o_op_ready,
     input  gen_op_t i_op,
     output logic o_op_valid,              // registered
     input  logic i_op_ready,
     output chan_op_t o_op
   );

   module aq_euler_rom (                   // constant table, combinational
     input  logic i_rom5,                  // 5-bit sequence when 1, 4-bit when 0
     input  logic [PAT_IDX_W-1:0] i_index,
     output logic [EULER_VEC_W-1:0] o_vector,
     output logic o_valid                  // index inside the selected table
   );

   module aq_sched (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_start,                 // clears state, keeps the bank state
     input  logic [GEN_W-1:0] i_tag_gen,   // test generation, changes only at i_start
     input  logic i_abort,                 // drop queued operations at an operation boundary
     input  logic i_isolate,               // stop issuing, withdraw presented commands
     input  logic i_op_valid,
     output logic o_op_ready,
     input  chan_op_t i_op,
     output logic o_rd_issue_valid,        // in the cycle of the RD column handshake
     output rd_issue_t o_rd_issue,
     input  logic i_rd_room,               // comparator and analyzer credit for one read
     input  logic i_reread_valid,
     output logic o_reread_ready,
     input  reread_req_t i_reread,
     input  logic i_release_valid,         // one per original read, when it is classed
     input  word_addr_t i_release_addr,
     input  logic i_drained,               // no read outstanding or being classed
     input  logic i_stop,                  // stop issuing after a comparator error
     output logic o_row_valid,
     input  logic i_row_ready,
     output row_cmd_e o_row_cmd,
     output logic [BANK_W-1:0] o_row_bank,
     output logic [ROW_W-1:0] o_row_addr,
     output logic o_col_valid,
     input  logic i_col_ready,
     output col_cmd_e o_col_cmd,
     output logic [BANK_W-1:0] o_col_bank,
     output logic [COL_W-1:0] o_col_addr,
     output logic [DATA_W-1:0] o_col_wdata,
     output logic [ECC_K-1:0] o_col_wcheck, // check bits of the codeword
     output logic o_col_bypass,            // !i_cfg.ecc_on on every RD and WR
     output logic [PORT_TAG_W-1:0] o_col_tag, // {i_tag_gen, issue number}
     output logic o_col_pair,
     output logic o_ended,                 // OPK_END taken and everything drained (level)
     output logic o_aborted,               // abort finished and everything drained (level)
     output logic o_blocked,               // a command is presented without ready
     output logic o_pausing,
     output logic o_broken_pair,           // pulse
     output logic o_reread_issued          // pulse
   );

   module aq_cmp (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_start,
     input  logic i_isolate,               // log the words left in classing
     input  logic i_rd_issue_valid,
     input  rd_issue_t i_rd_issue,
     output logic o_rd_room,
     input  logic [ANA_LEVEL_W-1:0] i_ana_level,
     input  logic i_rd_valid,
     input  logic [DATA_W-1:0] i_rd_data,
     input  logic [PAR_W-1:0] i_rd_par,
     input  logic [PORT_TAG_W-1:0] i_rd_tag,
     input  logic [ECC_K-1:0] i_rd_check,  // syndrome with ECC on
     input  sev_e i_rd_sev,
     input  logic i_rd_cpar,
     output logic o_reread_valid,
     input  logic i_reread_ready,
     output reread_req_t o_reread,
     output logic o_release_valid,
     output word_addr_t o_release_addr,
     output logic o_drained,
     output logic o_settled,               // nothing more to compare or report
     output logic o_fail_valid,            // one record per failing original read
     output fail_rec_t o_fail,
     output chan_evt_t o_evt,              // pulses (broken_pair is 0 here)
     output logic o_syn_valid,             // pulse, at most one a cycle
     output syn_evt_t o_syn,
     output logic o_stop,                  // read timeout or tag mismatch (level)
     output ch_err_e o_err,
     output logic [DISCARD_W-1:0] o_discard // reads left without a result by the error
   );

   module aq_log (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_start,                 // clears counters, FIFOs and histograms
     input  logic i_fail_valid,
     input  fail_rec_t i_fail,
     input  chan_evt_t i_evt,
     input  logic i_syn_valid,
     input  syn_evt_t i_syn,
     input  ch_state_e i_state,
     input  ch_err_e i_err,
     input  logic [BOUND_W-1:0] i_steps,
     input  logic i_isolated,
     input  logic [DISCARD_W-1:0] i_discard,
     input  rbus_req_t i_rbus,
     output rbus_rsp_t o_rbus
   );

   module aq_ra (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_start,                 // clears the analysis and takes i_seed
     input  bank_used_t [BANKS-1:0] i_seed,
     input  logic i_fail_valid,
     input  fail_rec_t i_fail,
     output logic [ANA_LEVEL_W-1:0] o_level, // input FIFO occupancy
     input  logic i_finalize,              // pulse, once the channel has ended
     input  logic i_complete,              // with i_finalize, done with all reads compared
     output logic o_final_done,            // level, from the end of allocation to the next start
     output bank_verdict_t [BANKS-1:0] o_verdict,
     input  logic [BANK_W-1:0] i_alloc_bank,
     output bank_alloc_t o_alloc,          // registered, for the bank of the previous cycle
     input  rbus_req_t i_rbus,
     output rbus_rsp_t o_rbus
   );

Shared units
~~~~~~~~~~~~

.. code-block:: systemverilog

   module aq_prog_store (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_reg_req,               // one instruction from the register window
     input  logic i_reg_write,
     input  logic [PC_W-1:0] i_reg_addr,
     input  logic [INSN_W-1:0] i_reg_wdata,
     output logic o_reg_gnt,
     output logic o_reg_rvalid,            // read data, one per granted read
     output logic [INSN_W-1:0] o_reg_rdata,
     input  logic i_chk_req,               // checker reads, one a cycle
     input  logic [PC_W-1:0] i_chk_addr,
     output logic o_chk_gnt,
     output logic o_chk_rvalid,
     output logic [INSN_W-1:0] o_chk_rdata,
     input  logic [CHANNELS-1:0] i_fetch_req,
     input  logic [CHANNELS-1:0][PC_W-1:0] i_fetch_pc,
     output logic [CHANNELS-1:0] o_fetch_gnt,
     output logic [CHANNELS-1:0] o_fetch_valid,
     output logic [INSN_W-1:0] o_fetch_insn
   );

   module aq_prog_check (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_start,                 // pulse from the register file
     output logic o_chk_req,
     output logic [PC_W-1:0] o_chk_addr,
     input  logic i_chk_gnt,
     input  logic i_chk_rvalid,
     input  logic [INSN_W-1:0] i_chk_rdata,
     output logic o_busy,
     output logic o_done,                  // pulse, with o_err
     output chk_err_e o_err,
     output logic [PC_W-1:0] o_err_pc,
     output logic [BOUND_W-1:0] o_bound    // valid from o_done with CHK_OK until the next start
   );

   module aq_disp (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_start,                 // checker passed
     input  logic i_abort,
     input  logic [CHANNELS-1:0] i_chan_abort,
     output logic [CHANNELS-1:0] o_ch_start,
     output logic [CHANNELS-1:0] o_ch_abort,
     output logic [CHANNELS-1:0] o_ch_isolate,
     output logic [CHANNELS-1:0] o_ch_adv_en,
     input  logic [CHANNELS-1:0] i_ch_room,
     input  logic [CHANNELS-1:0] i_ch_blocked,
     input  logic [CHANNELS-1:0] i_ch_pausing,
     input  logic [CHANNELS-1:0] i_ch_ana_done,
     input  ch_state_e [CHANNELS-1:0] i_ch_state,
     input  logic [CHANNELS-1:0][POP_W-1:0] i_ch_pop,
     output logic o_busy,                  // from i_start until the analysis of each enabled channel is done
     output logic o_done,                  // pulse
     output logic [CNT_W-1:0] o_gfail
   );

Program checker units
~~~~~~~~~~~~~~~~~~~~~

``aq_prog_check`` fetches the program, decodes each word, keeps the
element being checked and decides the error code and pc. The other checks
are placed in the submodules below, each with the assertions on its state.

.. list-table::
   :header-rows: 1

   * - Submodule
     - Contains
   * - ``aq_prog_geom``
     - The geometry, scramble and refresh-interval checks of the configuration
   * - ``aq_prog_sweep``
     - The empty-sweep probe of an element header, 20 rows by 5 columns for
       each conjugate type
   * - ``aq_prog_ops``
     - The format and pair checks of the operations of one element word, its
       dummy, conjugate and adjoining targets and its operation sums. One
       instance checks the header and one the extension words
   * - ``aq_prog_branch``
     - The eight pending branches, their landing checks and the check for a
       branch left open at ``OPC_LOOP_END`` or ``OPC_END``
   * - ``aq_prog_bound``
     - The loop levels, the partial sums and the sequence of products of the
       bound, with the multiply-accumulate unit ``aq_prog_mul``

``aq_prog_check`` decides the region rules of ``CHK_REGION`` from the
registers below. The row flags are computed from ``row_lo``, ``row_hi`` and
the registered over-range row mask in the cycle in which the element header
is taken, beside the address-range compares. The target flags are set from
the header and collect the extension words, and only operations up to
``ops_m1`` count. The element is refused at its last word when a target flag
is set and its row flag is clear, or when a zigzag flag is set. The refusal
in the bound step reads registered flags only.

.. list-table::
   :header-rows: 1

   * - Target flag
     - Row flag
     - Row flag set when
   * - ``dummy_r``
     - ``rows_whole_r``
     - ``row_lo`` is 0 and ``row_hi`` is M - 1
   * - ``adjoining_r``
     - ``rows_paired_r``
     - ``row_lo`` is even and ``row_hi`` is odd
   * - ``conjugate_r``
     - ``rows_conjugate_r``
     - ``row_lo`` is 0 or 1 and ``row_hi`` is M - 2 or M - 1. With 4 rows or
       fewer (bit 2 of the over-range mask set) it is set as
       ``rows_paired_r``
   * - (none)
     - ``zigzag_odd_r``, ``zigzag_turn_r``
     - A resistive-open zigzag over an odd row count, or against the
       direction of the first one

The assertion ``a_whole_rows_hold_conjugates`` requires ``rows_conjugate_r``
whenever ``rows_whole_r`` is set.

Channel engine
~~~~~~~~~~~~~~

``aq_chan`` wires the channel units and holds the channel state
(``ch_state_e``). A running channel (``CH_RUNNING``) moves to ``CH_DONE``
when the scheduler reports ``o_ended`` and to ``CH_ABORTED`` when it reports
``o_aborted``. It moves to ``CH_ERROR`` when the scheduler has closed the
test after a bound error or a comparator stop, and to ``CH_HUNG`` when the
dispatcher isolates it. The analyzer is finalized once the comparator has
settled, with ``i_complete`` set only for ``CH_DONE``.

In a syndrome-logging test (``cfg.ecc_on`` = 1) the analyzer keeps out of
the test. ``aq_ra`` takes the mode with ``i_start``, leaves its analysis and
window as they are, and drops the fail records of the test. Its
``o_final_done`` is low from the cycle after the start and high from the third
cycle after ``i_finalize``, so the channel reports the analysis done to the
dispatcher from the fourth cycle after the cycle in which it finalizes the
analyzer. ``aq_top`` gives ``i_test_start`` of the repair interface only for a
bypass test.

All channel engines are instances of one module. ``aq_top`` drives the
input ``i_enabled`` of each from the bit of that channel in
``chan_enable``, and the engine registers it with the rest of the
configuration. A channel outside the mask reports ``CH_DISABLED`` while it
is not running.

The engine also keeps the tag generation of the channel and drives
``i_tag_gen`` of the scheduler with it. The generation is a 4-bit count of
the ``i_start`` pulses of the channel and is cleared by reset. The scheduler
places it in bits 10 to 7 of each 11-bit tag, above the 7-bit issue number.
The comparator keeps a second count in the same way and checks each return
against it.

Note that a return that comes later than ``rd_timeout`` after its RD can
reach the comparator after the finalization, because the settle rule relies
on the array contract. The generation makes such a return stale in the next
test.

Submodules
~~~~~~~~~~

A unit past about 600 lines of logic is split into submodules, one module
per file. Their ports are internal to the unit and are not part of the
contract above. The register file, the repair interface, the analyzer front
end and the comparator are split in this way.

.. list-table::
   :header-rows: 1

   * - Unit
     - Submodule
     - Contents
   * - ``aq_regs``
     - ``aq_regs_access``
     - Arbitration between the APB and TAP requests, the access sequence,
       the program window and the forwarding to the register windows
   * - ``aq_regs``
     - ``aq_regs_cfg``
     - Configuration registers
   * - ``aq_repair``
     - ``aq_repair_fuse``
     - Fuse sequencer, which performs the fuse load after reset, the
       programming and read-back of the fuse words, the fuse handshake and
       its time-out
   * - ``aq_repair``
     - ``aq_repair_chain``
     - Chain shifter, which loads one record of each channel, shifts it out
       and compares the read-back pass
   * - ``aq_repair``
     - ``aq_repair_merge``
     - Merge of one allocation entry into a line of records
   * - ``aq_repair``
     - ``aq_repair_window``
     - Repair register window
   * - ``aq_ra_front``
     - ``aq_ra_store``
     - Match stage with its 64-entry compare, the line RAM and the bank swap
   * - ``aq_cmp``
     - ``aq_cmp_head``
     - Queue of outstanding reads with the flop array of their expected
       check bits, the test generation, the check of each return against
       the head, the compare pipeline and the first error
   * - ``aq_cmp``
     - ``aq_cmp_diff``
     - Miscompare mask, popcount and parity of an accepted return
   * - ``aq_cmp``
     - ``aq_cmp_credit``
     - Read credit and the count of discarded reads

``aq_regs`` keeps the engine state, the address decode and the read-out of
the global block. ``aq_repair`` keeps the command sequence, the line buffer,
the records RAM and the command result. It starts the fuse sequencer or the
chain shifter with a one-cycle start and waits for a one-cycle done. Because
neither runs outside that wait, the line buffer and the RAM have one user at
a time, which assertions in ``aq_repair`` check. ``aq_ra_front`` keeps the
fail pipeline, the cascade and the per-bank must-repair state. ``aq_cmp``
keeps the return register, classing, the re-read requests, the releases, the
report registers and the settle count.

Command scheduler
~~~~~~~~~~~~~~~~~

``aq_sched`` holds the lane registers, the tag counter, the pair state, the
tRFC timer, the start gap and the bank state, and it wires the submodules
below. The types of the scheduler and the window size come from
``aq_sched_pkg``. The timing and bank-state assertions of the whole
scheduler stay in ``aq_sched``, and each submodule carries the assertions on
its state.

.. list-table:: Submodules of ``aq_sched``
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``aq_sched_window``
     - The eight-entry look-ahead window, the row hit of each entry and the
       scan for the first entry whose row is not open
   * - ``aq_sched_col``
     - The column decision between the pair partner, a re-read and the head,
       with its timing, credit and write-hold checks
   * - ``aq_sched_row``
     - The row decision between PREA, REF and the PRE or ACT for a re-read or
       the scanned entry
   * - ``aq_sched_maint``
     - The refresh, pause and start-PREA sequence, with the refresh timer
       (``aq_sched_refresh``) and the pause counter (``aq_sched_pause``)
   * - ``aq_sched_run``
     - The run state of a test (abort, stop, isolation) and its closing
   * - ``aq_sched_bank``
     - The open row and the tRCD, tRAS, tRP and tWR timers of one bank
   * - ``aq_sched_hold``
     - The write-hold table
   * - ``aq_sched_split_cnt``
     - The 32-bit down counter in two halves, used by the refresh timer and
       the pause counter

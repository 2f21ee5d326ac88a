Design of the engine
====================

Aquileia-MBIST is built from one shared part and one channel engine per
channel. The shared part holds the test access port, the APB4 slave, the
register file, the program store and checker, the channel dispatcher and the
repair and fuse interface. Each channel engine holds the microcode
sequencer, the topological address generator, the data background generator,
the operation FIFO, the command scheduler, the response comparator, the fail
logger and the redundancy analyzer. All types and build parameters come from
``aq_pkg``. The two builds differ only in that package, selected by the
``AQ_BUILD_SMALL`` define in the build's file list.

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

Inside a channel every stage passes a valid/ready stream, and a transfer
takes place in a cycle in which both valid and ready are high. The
sequencer loads an element (header and extension words) into its operation
buffer and hands the sweep descriptor (``sweep_t``) to the address
generator. The address generator returns one address token
(``addr_tok_t``) per cycle, and the sequencer turns each token into the
element's operations, one operation (``gen_op_t``) per cycle, with repeats
expanded. The data generator adds the write or expected data and pushes a
``chan_op_t`` into the 16-entry operation FIFO in front of the scheduler.
The sequencer also emits a pause (``OPK_PAUSE``) and, once, the end marker
(``OPK_END``) into the same stream, so the scheduler sees them in program
order.

Unit boundaries
---------------

The port lists below are the contract between units. Names follow the house
style (``i_``/``o_`` prefixes, ``clk`` and synchronous active-low ``rst_n``).
A unit may add ports only by changing this section first.

Channel units
~~~~~~~~~~~~~

.. code-block:: systemverilog

   module aq_seq (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_start,                 // begin at pc 0, clears all state
     input  logic i_abort,                 // stop at the next operation boundary
     input  logic [BOUND_W-1:0] i_bound,   // checker's bound for this program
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
     output logic o_agen_flush,            // abort: drop the current sweep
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
     input  logic i_rom5,                  // 0: 4-bit sequence, 1: 5-bit sequence
     input  logic [PAT_IDX_W-1:0] i_index,
     output logic [EULER_VEC_W-1:0] o_vector,
     output logic o_valid                  // index inside the selected table
   );

   module aq_sched (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_start,                 // clears state, keeps the bank state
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
     input  logic i_stop,                  // comparator error: stop issuing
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
     output logic [TAG_W-1:0] o_col_tag,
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
     input  logic [TAG_W-1:0] i_rd_tag,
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
     output logic o_stop,                  // read timeout or tag mismatch (level)
     output ch_err_e o_err,
     output logic [DISCARD_W-1:0] o_discard // reads left without a result by the error
   );

   module aq_log (
     input  logic clk, rst_n,
     input  cfg_t i_cfg,
     input  logic i_start,                 // clears counters, FIFO and histograms
     input  logic i_fail_valid,
     input  fail_rec_t i_fail,
     input  chan_evt_t i_evt,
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
     input  logic i_complete,              // with i_finalize: done with every read compared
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
     input  logic i_reg_req,               // register window: one instruction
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
     output logic o_busy,                  // from i_start until every enabled channel's analysis is done
     output logic o_done,                  // pulse
     output logic [CNT_W-1:0] o_gfail
   );

Channel engine
~~~~~~~~~~~~~~

``aq_chan`` wires the channel units and holds the channel state
(``ch_state_e``). A channel leaves ``CH_RUNNING`` for ``CH_DONE`` when the
scheduler reports ``o_ended``, for ``CH_ABORTED`` when it reports
``o_aborted``, for ``CH_ERROR`` when the scheduler has closed the test after a
bound error or a comparator stop, and for ``CH_HUNG`` when the dispatcher
isolates it. The analyzer is finalized once the comparator has settled, with
``i_complete`` set only for ``CH_DONE``.

Every channel engine is the same module. ``aq_top`` drives its input
``i_enabled`` from the channel's bit of ``chan_enable``, and the engine
registers it with the rest of the configuration. A channel outside the mask
reports ``CH_DISABLED`` whenever it is not running.

Submodules
~~~~~~~~~~

A unit past about 600 lines of logic is split into submodules, one module
per file. Their ports are internal to the unit and are not part of the
contract above. The register file, the repair interface and the analyzer
front end contain these submodules.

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
     - Fuse sequencer: the fuse load after reset, programming and read-back
       of the fuse words, the fuse handshake and its time-out
   * - ``aq_repair``
     - ``aq_repair_chain``
     - Chain shifter: loads one record of every channel, shifts it out and
       compares the read-back pass
   * - ``aq_repair``
     - ``aq_repair_merge``
     - Merge of one allocation entry into a line of records
   * - ``aq_repair``
     - ``aq_repair_window``
     - Repair register window
   * - ``aq_ra_front``
     - ``aq_ra_store``
     - Match stage with its 64-entry compare, the line RAM and the bank swap

``aq_regs`` keeps the engine state, the address decode and the read-out of
the global block. ``aq_repair`` keeps the command sequence, the line buffer,
the records RAM and the command result. It starts the fuse sequencer or the
chain shifter with a one-cycle start and waits for a one-cycle done. Neither
runs outside that wait, so the line buffer and the RAM have one user at a
time, and assertions in ``aq_repair`` check this. ``aq_ra_front`` keeps the
fail pipeline, the cascade and the per-bank must-repair state.

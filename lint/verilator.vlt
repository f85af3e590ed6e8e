`verilator_config
// Waivers for Verilator -Wall. Each names the rule, the files and the reason.

// The shared package declares every field of the specification, and its constant
// functions take the whole configuration struct and use a few fields of it; a single lint
// top uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/idn_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/idn_pkg.sv"

// The codec package is read by every lint top (the shared file list) and its constants are
// used by the codec's units only: the other unit tops leave them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/codec/idn_codec_pkg.sv"

// The RAM macro table lists every macro of the platform; a build maps only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/idn_ram_pkg.sv"

// The lint harness of the common cells folds every output into registers that nothing reads.
lint_off -rule UNUSEDSIGNAL -file "*lint/harness/idn_lint_common.sv" -match "*fold_*"
// Its stimulus words are sliced to the width of each cell port; the upper bits stay unused.
lint_off -rule UNUSEDSIGNAL -file "*lint/harness/idn_lint_common.sv" -match "*stim_*"

// The simulation model of the clock gate is a latch transparent while the clock is low.
// the lint tool does not recognize the clock level as a latch enable and reports no latch.
lint_off -rule NOLATCH -file "*rtl/common/idn_clk_gate.sv"

// Lint harnesses drive unit inputs from wide stimulus words and fold outputs into one
// register; the unused stimulus bits and fold inputs carry no meaning.
lint_off -rule UNUSEDSIGNAL -file "*lint/harness/*" -match "*stim_*"
lint_off -rule UNUSEDSIGNAL -file "*lint/harness/*" -match "*fold*"

// Assertions name the reset in "disable iff"; Verilator counts that as a synchronous use
// of a net that the design uses as an asynchronous reset. No flop uses it synchronously.
lint_off -rule SYNCASYNCNET

// Die scheduler: shared structs arrive whole at its submodules, each of which uses only
// the fields of its part (control fields of ctl_i, command fields needed by the CAM, event
// fields needed by the die state, the dispatch record fields needed at acceptance).
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/idn_sched_die.sv" -match "*'pres_c_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/idn_sched_bld.sv" -match "*'ram_data_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/idn_sched_bld.sv" -match "*'c_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/idn_sched_rtq.sv" -match "*'ram_data_i'*"

// The lane table package selects the tables of a configuration from the whole configuration
// struct; its functions read the field degree, lane width and T_MAX only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/codec/idn_lane_tab_pkg.sv"
// idn_fifo with DEPTH = 2^n - 1 (the lane's spare-word FIFO): the count uses its whole
// range and the overflow assertion "count_q <= FULL_CNT" is constant true.
lint_off -rule CMPCONST -file "*rtl/common/idn_fifo.sv"

// Channel sequencer and PHY adapter: shared structs arrive whole at submodules that use
// only their part (timing and opcode fields of ctl_i, the fields of an operation a walker
// or a data path needs); FIFO occupancy outputs that no logic needs are left unused; the
// channel package's area function reads only the sector size and field degree of the
// configuration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/idn_seq_*.sv" -match "*'ctl_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/idn_seq_bus.sv" -match "*'job_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/idn_seq_walk.sv" -match "*'cop_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/idn_seq.sv" -match "*'release_cnt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/phy/idn_phy_rx.sv" -match "*'sec'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/phy/idn_phy_tx.sv" -match "*'ud'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/idn_seq*.sv" -match "*_cnt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/phy/idn_phy*.sv" -match "*_cnt'*"
// The channel package is compiled into every lint top; tops without a channel use none of
// its constants, and its area function reads two fields of the configuration struct.
lint_off -rule UNUSEDPARAM -file "*rtl/phy/idn_chan_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/phy/idn_chan_pkg.sv"
// The credit counter's assertion that a return is at most MAX_RET is constant for
// MAX_RET = 1 (a one-bit return); the check stays for wider returns.
lint_off -rule CMPCONST -file "*rtl/common/idn_credit_cnt.sv"

// Recovery engine: the stage-1 copies of the inputs and the control struct are whole
// structs of which each operation uses its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rec/idn_rec.sv" -match "*'ctl_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rec/idn_rec.sv" -match "*'s1_*_q'*"

// The die scheduler's local package is read by every lint top through the file list; tops
// other than the scheduler's use none of its constants.
lint_off -rule UNUSEDPARAM -file "*rtl/sched/idn_sched_pkg.sv"
// The retry sequence of a die uses the retry fields of ctl_i and the tag, kind and event
// fields of the die's channel events.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/idn_sched_retry.sv" -match "*'ctl_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/idn_sched_retry.sv" -match "*'ev_i'*"

// Generated Chien and CRC fold tables: each package carries its geometry constants for
// checking and the CRC fold tables that only the correction unit reads.
lint_off -rule UNUSEDPARAM -file "*rtl/codec/tables/idn_chien_tab_*.sv"
// Elaboration-time helpers take the whole configuration or a 32-bit table index and use a
// few bits of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/codec/idn_codec_pkg.sv" -match "*function variable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/codec/idn_chien.sv" -match "*function variable*"

// Codec top: of ctl_i only the erased threshold is used; the other fields are for other units.
lint_off -rule UNUSEDSIGNAL -file "*rtl/codec/idn_codec.sv" -match "*'ctl_i'*"

// The buffer manager's free and next-table arbiters select by their one-hot grant; the
// binary grant index of the common arbiter is not needed there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/buf/idn_buf_alloc.sv" -match "*free_idx*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/buf/idn_buf_alloc.sv" -match "*nxt_idx*"

// The DMA's scatter list walker registers the whole tag table entry; the XOR control in it
// is for the DMA's XOR paths, not the walker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/idn_dma_sgl.sv" -match "*'sgl_q'*"
// Top: the XOR engine's stream 0 ready stays unused while the program stream is not built
// (the front end refuses programs with XOR control).
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/idn_top.sv" -match "*'xor_sw_ready'*"

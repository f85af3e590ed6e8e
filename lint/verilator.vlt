`verilator_config
// Waivers for Verilator -Wall. Each names the rule, the files and the reason. Every waiver
// below matched at least one warning of make lint on this version's RTL (checked by a lint
// run of every lint top and shipped top with no waiver at all).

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

// The SECDED package is read by every lint top (the common file list); its width limits are
// used by the SECDED cells only, which only the common-cell harness instantiates.
lint_off -rule UNUSEDPARAM -file "*rtl/common/idn_secded_pkg.sv"

// The simulation model of the clock gate is a latch transparent while the clock is low;
// the lint tool does not recognize the clock level as a latch enable and reports no latch.
lint_off -rule NOLATCH -file "*rtl/common/idn_clk_gate.sv"

// Lint harnesses drive unit inputs from wide stimulus words and fold outputs into registers
// that nothing reads; the unused stimulus bits and fold registers carry no meaning.
lint_off -rule UNUSEDSIGNAL -file "*lint/harness/*" -match "*stim_*"
lint_off -rule UNUSEDSIGNAL -file "*lint/harness/*" -match "*fold*"

// The lint tool reports a reset net as used both synchronously and asynchronously in two cases
// here: the assertions name the reset in "disable iff" (a lint run with the assertions left
// out, SYNTHESIS defined, reports none of these), and the common cells' lint harness drives
// the reset synchronizer's reset input from a register of its stimulus (rst_req_nq). No flop
// of the RTL uses a reset synchronously.
lint_off -rule SYNCASYNCNET

// Die scheduler: whole records arrive at units that each read the fields of their part:
// the die engine's registered reservation candidate, the command builder's command record
// from the command RAM and its registered candidate, the retry queue's command record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/idn_sched_die.sv" -match "*'pres_c_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/idn_sched_bld.sv" -match "*'ram_data_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/idn_sched_bld.sv" -match "*'c_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/idn_sched_rtq.sv" -match "*'ram_data_i'*"

// The lane table package selects the tables of a configuration from the whole configuration
// struct; its functions read the field degree, lane width and T_MAX only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/codec/idn_lane_tab_pkg.sv"

// Channel sequencer and PHY adapter: whole structs arrive at submodules that use only their
// part (timing and opcode fields of ctl_i; the fields of an operation the walker needs; the
// job fields of the step execution, whose step list flag, first-column flag and cut planes
// are read by the bus engine and its read output; the fields of a transmit descriptor the
// transmit path needs); FIFO and credit occupancy outputs that no logic needs are left
// unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/idn_seq_*.sv" -match "*'ctl_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/idn_seq_beat.sv" -match "*'job_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/idn_seq_walk.sv" -match "*'cop_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/phy/idn_phy_tx.sv" -match "*'ud'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/idn_seq*.sv" -match "*_cnt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/phy/idn_phy*.sv" -match "*_cnt'*"
// The channel package is compiled into every lint top; tops without a channel use none of
// its constants; its area function reads two fields of the configuration struct, and its
// job class functions a few fields of the whole job.
lint_off -rule UNUSEDPARAM -file "*rtl/phy/idn_chan_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/phy/idn_chan_pkg.sv"

// Recovery engine: of the control struct each operation uses its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rec/idn_rec.sv" -match "*'ctl_i'*"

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

# Layout, boot configuration: the codec (idn_codec, u_codec) as one hierarchical run. Its
# parts are blocks (syn/pnr_codec/<block>/config.mk): the dispatch, the lane, the solver
# pool, the Chien engine and the correction unit, each laid out by its part's settings to
# a LEF abstract and timing models; this run places them as macros and lays out the glue
# (slot tracking, syndrome arbiter, clean-sector check and FIFO, degree FIFO, Chien engine
# pick, result and encode-done merges).
export DESIGN_NICKNAME = idn_pnr_codec
export DESIGN_NAME = idn_syn_codec
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_codec.sv
BLOCKS = idn_syn_codec_disp idn_syn_lane idn_syn_kes_pool idn_syn_chien idn_syn_corr
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

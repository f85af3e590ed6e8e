# Layout, boot configuration: block of the hierarchical codec run (syn/pnr_codec), the Chien
# search engine, with the settings of its part run (syn/pnr_chien) and those of a block
# (syn/pnr.mk).
IDN_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../../pnr_chien/config.mk
export DESIGN_NICKNAME = idn_pnr_codec_idn_syn_chien

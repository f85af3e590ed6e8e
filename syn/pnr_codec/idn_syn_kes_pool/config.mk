# Layout, boot configuration: block of the hierarchical codec run (syn/pnr_codec), the key
# equation solver pool, with the settings of its part run (syn/pnr_kes_pool) and those of a
# block (syn/pnr.mk).
IDN_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../../pnr_kes_pool/config.mk
export DESIGN_NICKNAME = idn_pnr_codec_idn_syn_kes_pool

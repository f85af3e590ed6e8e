#!/usr/bin/env bash
# equiv_lane.sh REV CFG BUILD_DIR
# Sequential equivalence of the codec lane of git revision REV (gold) and of the working
# tree (gate) in configuration CFG (BOOT or DATACENTER), with Yosys: both read through
# read_slang with the working tree's submodules, flattened, memories mapped to flops,
# asynchronous resets made synchronous; the gate's registers moved into idn_lane_enc are
# renamed to their gold names; then equiv_make, equiv_simple -seq 5, equiv_induct -seq 5 and
# equiv_status -assert. A missing tool, a read error or an unproven cell fails.
set -eu
rev=$1; cfg=$2; build=$3
command -v yosys >/dev/null || { echo "yosys not found"; exit 1; }
out=$build/equiv_lane.$cfg
mkdir -p "$out"
git show "$rev:rtl/codec/idn_lane.sv" | sed 's/^module idn_lane #(/module idn_lane_gold #(/' \
  >"$out/gold.sv"
grep -q '^module idn_lane_gold' "$out/gold.sv" || { echo "no idn_lane in $rev"; exit 1; }
# Two wrappers with flat ports around the gold and the gate lane.
{
  echo '`include "idn_typedefs.svh"'
  echo 'package eq_types_pkg;'
  echo '  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;'
  echo '  `IDN_TYPEDEFS(CFG)'
  echo 'endpackage'
  for m in gold gate; do
    mod=idn_lane; [ $m = gold ] && mod=idn_lane_gold
    cat <<SV
module eq_$m (
    input logic clk, input logic rst_n,
    input logic [\$bits(idn_codec_pkg::idn_lane_job_t)-1:0] job,
    input logic job_valid, output logic job_ready,
    output logic [\$bits(eq_types_pkg::buf_req_t)-1:0] buf_req,
    output logic buf_req_valid, input logic buf_req_ready,
    input logic [\$bits(eq_types_pkg::buf_rsp_t)-1:0] buf_rsp, input logic buf_rsp_valid,
    output logic [\$bits(eq_types_pkg::syn_job_t)-1:0] syn,
    output logic syn_valid, input logic syn_ready,
    output logic [\$bits(idn_pkg::idn_enc_done_t)-1:0] enc_done,
    output logic enc_done_valid, input logic enc_done_ready);
  import eq_types_pkg::*;
  $mod #(.CFG(CFG), .buf_req_t(buf_req_t), .buf_rsp_t(buf_rsp_t), .syn_job_t(syn_job_t))
  u_lane (.clk_i(clk), .rst_ni(rst_n), .job_i(job), .job_valid_i(job_valid),
      .job_ready_o(job_ready), .buf_req_o(buf_req), .buf_req_valid_o(buf_req_valid),
      .buf_req_ready_i(buf_req_ready), .buf_rsp_i(buf_rsp), .buf_rsp_valid_i(buf_rsp_valid),
      .syn_o(syn), .syn_valid_o(syn_valid), .syn_ready_i(syn_ready), .enc_done_o(enc_done),
      .enc_done_valid_o(enc_done_valid), .enc_done_ready_i(enc_done_ready));
endmodule
SV
  done
} >"$out/wrap.sv"
for m in gold gate; do
  TMPDIR=/tmp yosys -q -l "$out/read_$m.log" -p "
    read_slang -Irtl/common -f rtl/rtl.f $out/gold.sv $out/wrap.sv -DIDN_CFG=IDN_CFG_$cfg -DSYNTHESIS --top eq_$m;
    hierarchy -top eq_$m; proc; flatten; memory; opt_clean; async2sync; opt_clean;
    tee -q -o $out/${m}_wires.txt select -list eq_$m/w:*;
    write_rtlil $out/$m.il" >/dev/null
done
python3 - "$out" <<'PY'
import sys
out = sys.argv[1]
gate = [l.strip().split('/', 1)[1] for l in open(out + '/gate_wires.txt') if '/' in l]
have = set(gate)
cmds = ['cd eq_gate']
for w in gate:
    if 'u_lane.u_enc.' in w:
        new = w.replace('u_lane.u_enc.', 'u_lane.')
        if new not in have:
            cmds.append('rename %s %s' % (w, new))
            have.add(new)
cmds.append('cd ..')
open(out + '/rename.ys', 'w').write('\n'.join(cmds) + '\n')
PY
TMPDIR=/tmp yosys -l "$out/equiv.log" -p "
  read_rtlil $out/gold.il; read_rtlil $out/gate.il; script $out/rename.ys;
  equiv_make eq_gold eq_gate equiv; hierarchy -top equiv;
  equiv_simple -seq 5; equiv_induct -seq 5; equiv_status -assert" >/dev/null
grep -A2 'Found [0-9]* \$equiv cells' "$out/equiv.log" | tail -3

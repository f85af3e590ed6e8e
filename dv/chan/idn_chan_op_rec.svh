// idn_chan_op_rec: one operation sent to the channel and what the specification makes of
// it: the selected sectors in chain order (increasing sector index, plane 0 first) with
// their slots, the expected raw area bytes and zero counts of a read, the area bytes of a
// program, the expected status, result and fail planes, and the events and decode jobs
// seen so far.
class idn_chan_op_rec;
  idn_pkg::idn_op_t op;
  int unsigned id;
  int unsigned nsect;
  int unsigned sects[$];  // sector index in the two-plane page (sect_index)
  int unsigned planes[$];  // plane of each selected sector
  int unsigned idxs[$];  // sector index within its plane
  int unsigned slots[$];
  idn_nand_page area[$];  // read: raw bytes expected from the die; program: slot bytes
  int unsigned exp_zero[$];
  bit got_job[$];
  logic [1:0] exp_fail;
  logic [31:0] exp_result;
  bit chk_result;
  bit expect_timeout;
  int unsigned n_dd, n_od, n_to, n_jobs, n_susp, n_res;
  int unsigned n_drop;  // dropped decode jobs (sectors cut or discarded by an abort)
  bit aborted_tag[2];  // the plane's tag was aborted
  bit presented, accepted, done;
  longint t_pres, t_acc, t_done, t_dd;

  function new(int unsigned id, idn_pkg::idn_op_t op);
    this.id = id;
    this.op = op;
    nsect = 0;
    exp_fail = '0;
    exp_result = '0;
    if (op.kind == IDN_NOP_READ || op.kind == IDN_NOP_PROGRAM) begin
      for (int p = 0; p < 2; p++) begin
        if (!op.plane_mask[p]) continue;
        for (int i = 0; i < SPP; i++) begin
          if (op.sect_mask[IDN_SPP_MAX*p+i]) begin
            sects.push_back(sect_index(p, i));
            planes.push_back(p);
            idxs.push_back(i);
            got_job.push_back(1'b0);
            nsect++;
          end
        end
      end
    end
  endfunction

  // Sector index in the two-plane page (decode jobs, address tag, scrambler seed): the
  // sectors of plane 0, then those of plane 1, numbered densely (p * SPP + i). The sector
  // mask keeps its own layout (bit 16p + i).
  static function int unsigned sect_index(int unsigned p, int unsigned i);
    return p * SPP + i;
  endfunction

  function string str();
    return $sformatf(
        "op%0d %s die %0d planes %b block %0d page %0d mask %08X t %0d",
        id,
        op.kind.name(),
        op.ldie,
        op.plane_mask,
        op.block,
        op.page,
        op.sect_mask,
        op.t
    );
  endfunction
endclass

// dma_rcmd: one read command of the bench, as the recovery engine holds it.
// Function: tag, scatter list and the sectors still to deliver (in delivery order); stops
//   delivering after the tag's AXI_ERR event or an abort, as the recovery engine does.
class dma_rcmd;
  idn_tag_t    tag;
  idn_sgl_t    sgl;
  bit          raw;
  int unsigned t;
  int          sects                                                      [$];
  int          dlv_idx                                                    [$];
  int          abort_at;  // deliveries sent before the abort, -1 for none
  bit          stop;
  bit          err;
  bit          released;

  function bit feeding();
    return !stop && (sects.size() != 0);
  endfunction
endclass

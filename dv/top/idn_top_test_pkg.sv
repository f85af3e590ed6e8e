// idn_top_test_pkg: the top-level tests (one class per included file) and create(), which
// builds the test named by the +test= plusarg.
package idn_top_test_pkg;
  import idn_pkg::*;
  import idn_env_pkg::*;

  `include "idn_test_smoke.svh"
  `include "idn_test_regs.svh"
  `include "idn_test_ecc.svh"
  `include "idn_test_status_fail.svh"
  `include "idn_test_axi_err.svh"
  `include "idn_test_small.svh"
  `include "idn_test_invalid.svh"
  `include "idn_test_abort.svh"
  `include "idn_test_erased.svh"
  `include "idn_test_retry.svh"
  `include "idn_test_raw.svh"
  `include "idn_test_random.svh"
  `include "idn_test_reset_traffic.svh"
  `include "idn_test_acc_read.svh"
  `include "idn_test_acc_dq.svh"
  `include "idn_test_acc_prog.svh"
  `include "idn_test_acc_codec.svh"
  `include "idn_test_tplus1.svh"
  `include "idn_test_tswitch.svh"
  `include "idn_test_timeout.svh"
  `include "idn_test_retry_tab.svh"
  `include "idn_test_abort_mid.svh"
  `include "idn_test_suspend.svh"
  `include "idn_test_multi.svh"
  `include "idn_test_host.svh"
  `include "idn_test_fe.svh"
  `include "idn_test_timing.svh"
  `include "idn_test_codec_tput.svh"
  `include "idn_test_regs_reset.svh"
  `include "idn_test_cache_fail.svh"
  `include "idn_test_wrr.svh"
  `include "idn_test_retry_many.svh"
  `include "idn_test_retry_faddr.svh"
  `include "idn_test_prog_reset.svh"
  `include "idn_test_read_tmo_data.svh"
  `include "idn_test_poll_lat.svh"
  `include "idn_test_tag_reuse.svh"
  `include "idn_test_regs_ctl.svh"
  `include "idn_test_sq_restart.svh"
  `include "idn_test_wrr_spread.svh"
  `include "idn_test_regulator.svh"
  `include "idn_test_xor_base.svh"
  `include "idn_test_xor_rebuild.svh"
  `include "idn_test_xor_acc_read.svh"
  `include "idn_test_xor_parity.svh"
  `include "idn_test_xor_parity_wait.svh"
  `include "idn_test_xor_poison.svh"
  `include "idn_test_xor_invalid.svh"
  `include "idn_test_xor_random.svh"
  `include "idn_test_xor_stripe_all.svh"
  `include "idn_test_xor_tput_prog.svh"
  `include "idn_test_xor_tput_read.svh"
  `include "idn_xor_ar_watch.svh"
  `include "idn_test_xor_abort.svh"
  `include "idn_xor_aw_watch.svh"
  `include "idn_test_xor_abort_rule.svh"
  `include "idn_test_xor_clear_race.svh"
  `include "idn_test_xor_tmo.svh"
  `include "idn_test_xor_reset.svh"
  `include "idn_test_xor_busy.svh"
  `include "idn_test_cb_base.svh"
  `include "idn_test_cb.svh"
  `include "idn_test_cb_fault.svh"
  `include "idn_test_cb_rate.svh"
  `include "idn_test_cb_random.svh"
  `include "idn_test_cb_fair.svh"
  `include "idn_test_cb_self.svh"
  `include "idn_test_cb_prog_mix.svh"
  `include "idn_test_cb_feat_tmo.svh"
  `include "idn_test_cb_cache_reset.svh"
  `include "idn_test_cb_random_tmo.svh"
  `include "idn_nand_ops.svh"
  `include "idn_test_plane_tmo.svh"
  `include "idn_test_read_hot.svh"
  `include "idn_test_susp_wb.svh"
  `include "idn_test_abort_hole.svh"
  `include "idn_test_abort_cut.svh"
  `include "idn_test_rsv_hot.svh"
  `include "idn_test_erase_hot.svh"
  `include "idn_test_susp_rb.svh"
  `include "idn_test_susp_poll.svh"

  function automatic idn_test_base create(string name, idn_env env);
    case (name)
      "regulator": begin
        idn_test_regulator x = new(env);
        return x;
      end
      "plane_tmo": begin
        idn_test_plane_tmo x = new(env);
        return x;
      end
      "read_hot": begin
        idn_test_read_hot x = new(env);
        return x;
      end
      "susp_wb": begin
        idn_test_susp_wb x = new(env);
        return x;
      end
      "abort_hole": begin
        idn_test_abort_hole x = new(env);
        return x;
      end
      "abort_cut": begin
        idn_test_abort_cut x = new(env);
        return x;
      end
      "rsv_hot": begin
        idn_test_rsv_hot x = new(env);
        return x;
      end
      "erase_hot": begin
        idn_test_erase_hot x = new(env);
        return x;
      end
      "susp_rb": begin
        idn_test_susp_rb x = new(env);
        return x;
      end
      "susp_poll": begin
        idn_test_susp_poll x = new(env);
        return x;
      end
      "smoke": begin
        idn_test_smoke x = new(env);
        return x;
      end
      "regs_ctl": begin
        idn_test_regs_ctl x = new(env);
        return x;
      end
      "regs": begin
        idn_test_regs x = new(env);
        return x;
      end
      "ecc": begin
        idn_test_ecc x = new(env);
        return x;
      end
      "status_fail": begin
        idn_test_status_fail x = new(env);
        return x;
      end
      "axi_err": begin
        idn_test_axi_err x = new(env);
        return x;
      end
      "small": begin
        idn_test_small x = new(env);
        return x;
      end
      "invalid": begin
        idn_test_invalid x = new(env);
        return x;
      end
      "abort": begin
        idn_test_abort x = new(env);
        return x;
      end
      "erased": begin
        idn_test_erased x = new(env);
        return x;
      end
      "retry": begin
        idn_test_retry x = new(env);
        return x;
      end
      "raw": begin
        idn_test_raw x = new(env);
        return x;
      end
      "random": begin
        idn_test_random x = new(env);
        return x;
      end
      "reset_traffic": begin
        idn_test_reset_traffic x = new(env);
        return x;
      end
      "acc_read": begin
        idn_test_acc_read x = new(env);
        return x;
      end
      "poll_lat": begin
        idn_test_poll_lat x = new(env);
        return x;
      end
      "acc_dq": begin
        idn_test_acc_dq x = new(env);
        return x;
      end
      "acc_prog": begin
        idn_test_acc_prog x = new(env);
        return x;
      end
      "acc_codec": begin
        idn_test_acc_codec x = new(env);
        return x;
      end
      "tplus1": begin
        idn_test_tplus1 x = new(env);
        return x;
      end
      "tswitch": begin
        idn_test_tswitch x = new(env);
        return x;
      end
      "timeout": begin
        idn_test_timeout x = new(env);
        return x;
      end
      "retry_tab": begin
        idn_test_retry_tab x = new(env);
        return x;
      end
      "abort_mid": begin
        idn_test_abort_mid x = new(env);
        return x;
      end
      "suspend": begin
        idn_test_suspend x = new(env);
        return x;
      end
      "multi": begin
        idn_test_multi x = new(env);
        return x;
      end
      "host": begin
        idn_test_host x = new(env);
        return x;
      end
      "fe": begin
        idn_test_fe x = new(env);
        return x;
      end
      "timing": begin
        idn_test_timing x = new(env);
        return x;
      end
      "codec_tput": begin
        idn_test_codec_tput x = new(env);
        return x;
      end
      "regs_reset": begin
        idn_test_regs_reset x = new(env);
        return x;
      end
      "cache_fail": begin
        idn_test_cache_fail x = new(env);
        return x;
      end
      "wrr": begin
        idn_test_wrr x = new(env);
        return x;
      end
      "retry_many": begin
        idn_test_retry_many x = new(env);
        return x;
      end
      "retry_faddr": begin
        idn_test_retry_faddr x = new(env);
        return x;
      end
      "prog_reset": begin
        idn_test_prog_reset x = new(env);
        return x;
      end
      "read_tmo_data": begin
        idn_test_read_tmo_data x = new(env);
        return x;
      end
      "tag_reuse": begin
        idn_test_tag_reuse x = new(env);
        return x;
      end
      "sq_restart": begin
        idn_test_sq_restart x = new(env);
        return x;
      end
      "wrr_spread": begin
        idn_test_wrr_spread x = new(env);
        return x;
      end
      "xor_rebuild": begin
        idn_test_xor_rebuild x = new(env);
        return x;
      end
      "xor_acc_read": begin
        idn_test_xor_acc_read x = new(env);
        return x;
      end
      "xor_parity": begin
        idn_test_xor_parity x = new(env);
        return x;
      end
      "xor_parity_wait": begin
        idn_test_xor_parity_wait x = new(env);
        return x;
      end
      "xor_poison": begin
        idn_test_xor_poison x = new(env);
        return x;
      end
      "xor_invalid": begin
        idn_test_xor_invalid x = new(env);
        return x;
      end
      "xor_random": begin
        idn_test_xor_random x = new(env);
        return x;
      end
      "xor_abort": begin
        idn_test_xor_abort x = new(env);
        return x;
      end
      "xor_stripe_all": begin
        idn_test_xor_stripe_all x = new(env);
        return x;
      end
      "xor_tput_prog": begin
        idn_test_xor_tput_prog x = new(env);
        return x;
      end
      "xor_tput_read": begin
        idn_test_xor_tput_read x = new(env);
        return x;
      end
      "xor_abort_rule": begin
        idn_test_xor_abort_rule x = new(env);
        return x;
      end
      "xor_clear_race": begin
        idn_test_xor_clear_race x = new(env);
        return x;
      end
      "xor_tmo": begin
        idn_test_xor_tmo x = new(env);
        return x;
      end
      "xor_reset": begin
        idn_test_xor_reset x = new(env);
        return x;
      end
      "xor_busy": begin
        idn_test_xor_busy x = new(env);
        return x;
      end
      "cb": begin
        idn_test_cb x = new(env);
        return x;
      end
      "cb_fault": begin
        idn_test_cb_fault x = new(env);
        return x;
      end
      "cb_rate": begin
        idn_test_cb_rate x = new(env);
        return x;
      end
      "cb_fair": begin
        idn_test_cb_fair x = new(env);
        return x;
      end
      "cb_self": begin
        idn_test_cb_self x = new(env);
        return x;
      end
      "cb_prog_mix": begin
        idn_test_cb_prog_mix x = new(env);
        return x;
      end
      "cb_feat_tmo": begin
        idn_test_cb_feat_tmo x = new(env);
        return x;
      end
      "cb_cache_reset": begin
        idn_test_cb_cache_reset x = new(env);
        return x;
      end
      "cb_random_tmo": begin
        idn_test_cb_random_tmo x = new(env);
        return x;
      end
      "cb_random": begin
        idn_test_cb_random x = new(env);
        return x;
      end
      default: return null;
    endcase
  endfunction
endpackage

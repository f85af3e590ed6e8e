// chan_timing_max: the random mix of chan_random with every NAND timing register set well
// above its reset value (and T_FEAT with the die's feature busy time at 800 cycles), so that
// each timing counter of the channel runs long; the PHY model checks each timing.
class idn_chan_test_timing_max extends idn_chan_test_random;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    ctl.tim[IDN_TIM_CA]   = 12;
    ctl.tim[IDN_TIM_ADL]  = 200;
    ctl.tim[IDN_TIM_WHR]  = 150;
    ctl.tim[IDN_TIM_RHW]  = 120;
    ctl.tim[IDN_TIM_CCS]  = 250;
    ctl.tim[IDN_TIM_WB]   = 100;
    ctl.tim[IDN_TIM_RR]   = 40;
    ctl.tim[IDN_TIM_CS]   = 30;
    ctl.tim[IDN_TIM_CH]   = 20;
    ctl.tim[IDN_TIM_FEAT] = 800;
    foreach (env.phy.die[d]) env.phy.die[d].t_feat = 800;
    random_backpressure(50);
    apply();
  endfunction
endclass

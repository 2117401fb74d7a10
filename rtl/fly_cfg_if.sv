interface fly_cfg_if;
  import fly_pkg::*;

  cfg_t              cfg;
  timing_t           tim;
  logic [SP_W-1:0]   active_sp;

  modport regs(output cfg, output tim, output active_sp);
  modport unit(input cfg, input tim, input active_sp);
endinterface

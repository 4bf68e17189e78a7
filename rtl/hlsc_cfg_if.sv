// Active configuration from the register file.
interface hlsc_cfg_if;
  import hlsc_pkg::*;

  hlsc_cfg_t cfg;

  modport regs(output cfg);
  modport unit(input cfg);
endinterface

`verilator_config

// Keep tiles and system agents as modules of their own, so that every instance of one
// shape shares its code and large builds compile in a fraction of the time
no_inline -module "obm_tile"
no_inline -module "obm_sys_agent"

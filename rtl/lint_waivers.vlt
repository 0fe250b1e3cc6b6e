`verilator_config
// Verilator lint waivers for rtl/. Each waiver states its reason.

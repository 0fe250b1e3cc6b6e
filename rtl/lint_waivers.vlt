// Lint waivers for rtl/; each waiver states its reason.
`verilator_config

# hook of the top's global routing step (pnr.mk): the setup repair on global
# routes may give long late nets wider wires, up to four times the least width
set_opt_config -wide_late_nets 4

[options]
mode prove
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS --top fv_droop_bound wk_pkg.sv wk_sense_site.sv wk_sense.sv wk_droop_domain.sv wk_droop.sv fv_droop_bound.sv
prep -top fv_droop_bound

[files]
rtl/wk_pkg.sv
rtl/wk_sense_site.sv
rtl/wk_sense.sv
rtl/wk_droop_domain.sv
rtl/wk_droop.sv
dv/formal/droop/fv_droop_bound.sv

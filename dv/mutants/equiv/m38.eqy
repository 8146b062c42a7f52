# parameters: HOT_SETS HOT_WAYS HOT_BEATS D_MAX

# The list reader, entry pipeline and row tracker are the same on both sides,
# so they are black boxes whose inputs are compared. The lowest free tag and
# the issue enable are left unmatched, so that each partition that reads the
# free tag also holds the rule that it is read only when a tag is free.
[gold]
read_slang --top fsh_hot_fill @PARAMS@ --blackboxed-module fsh_hot_fill_list --blackboxed-module fsh_hot_fill_entry --blackboxed-module fsh_hot_fill_rows rtl/fsh_pkg.sv rtl/fsh_ram_1r1w.sv rtl/fsh_hot_fill_pkg.sv rtl/fsh_hot_fill_list.sv rtl/fsh_hot_fill_entry.sv rtl/fsh_hot_fill_rows.sv rtl/fsh_hot_fill.sv
prep -top fsh_hot_fill

[gate]
read_slang --top fsh_hot_fill @PARAMS@ --blackboxed-module fsh_hot_fill_list --blackboxed-module fsh_hot_fill_entry --blackboxed-module fsh_hot_fill_rows rtl/fsh_pkg.sv rtl/fsh_ram_1r1w.sv rtl/fsh_hot_fill_pkg.sv rtl/fsh_hot_fill_list.sv rtl/fsh_hot_fill_entry.sv rtl/fsh_hot_fill_rows.sv @GATE@/rtl/fsh_hot_fill.sv
prep -top fsh_hot_fill

[match fsh_hot_fill]
gold-nomatch tag_free
gate-nomatch tag_free
gold-nomatch tag_free_any
gate-nomatch tag_free_any
gold-nomatch issue_go
gate-nomatch issue_go

# The module without its parts is small, so one partition holds it
[collect fsh_hot_fill]
group *

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

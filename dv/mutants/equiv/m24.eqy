# parameters: ARRAY_N D_MAX

[gold]
read_slang --top fsh_ia_seq @PARAMS@ rtl/fsh_pkg.sv rtl/fsh_ia_seq.sv
prep -top fsh_ia_seq

[gate]
read_slang --top fsh_ia_seq @PARAMS@ rtl/fsh_pkg.sv @GATE@/rtl/fsh_ia_seq.sv
prep -top fsh_ia_seq

# The module is small, so one partition holds it
[collect fsh_ia_seq]
group *

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

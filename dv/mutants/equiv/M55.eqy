# M55 against the original TNR walk. Undriven nets, undefined values and
# register start values are set to 0 on both sides, so that partitions the
# fault does not touch are the same logic on both sides for ABC.
[gold]
read_slang rtl/pkg/afl_pkg.sv rtl/common/color/afl_color_pkg.sv rtl/out_color/afl_out_pkg.sv rtl/tnr/afl_tnr_pkg.sv rtl/tnr/afl_tnr_walk.sv --top afl_tnr_walk
prep -top afl_tnr_walk
flatten
setundef -undriven -init -zero

[gate]
read_slang rtl/pkg/afl_pkg.sv rtl/common/color/afl_color_pkg.sv rtl/out_color/afl_out_pkg.sv rtl/tnr/afl_tnr_pkg.sv build/mutants/M55/rtl/tnr/afl_tnr_walk.sv --top afl_tnr_walk
prep -top afl_tnr_walk
flatten
setundef -undriven -init -zero

[collect *]
join *

# The SAT solver of yosys takes minutes to build the wide selects of the
# partitions below before its time limit starts, so they go to ABC; bitwuzla
# takes the neighbourhood register and whatever the others leave
[strategy sat]
use sat
depth 1
timeout 30
noapply afl_tnr_walk.hood
noapply afl_tnr_walk.m_base
noapply afl_tnr_walk.m_cur
noapply afl_tnr_walk.prev_new
noapply afl_tnr_walk.v_chroma_q
noapply afl_tnr_walk.w_cur_q
noapply afl_tnr_walk.cur_left
noapply afl_tnr_walk.m_chroma

[strategy abc]
use sby
engine abc pdr
xprop off
timeout 300
noapply afl_tnr_walk.hood

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 1

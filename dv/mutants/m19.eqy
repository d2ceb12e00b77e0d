# =============================================================================
# m19.eqy : flow cache slice against the m19 copy of its data stages
# =============================================================================

# The changed default of end_record is seen only by the slice's flow-end
# queue, which stores it on end_push alone. The slice is therefore compared
# at proof size with its data stages and that queue in place. Its other
# submodules are unchanged by the row and stand as black boxes whose inputs
# are compared. The names of the changed net and of the push that guards it
# are left unmatched, so that both meet in the partition of the queue's
# entries, and each net's bits form one partition. Flops without a reset
# start at zero in both copies.

# The queue's entries are proved by PDR, because SAT induction on them runs
# into the time-out. Every other partition is proved by SAT, with PDR as the
# fallback.

[gold]
read_slang --keep-hierarchy --ignore-assertions --dir-prefix @ROOT@/ -f @ROOT@/rtl/common/macros/macros.f -f @ROOT@/rtl/common/common.f -f @ROOT@/rtl/flowctx/flowctx.f --top jm_flowctx_slice -G CFG=jm_pkg::JM_CFG_PROOF
hierarchy -top jm_flowctx_slice
setattr -mod -set keep_hierarchy 1 *
setattr -mod -unset keep_hierarchy jm_flowctx_slice jm_flowctx_data$jm_flowctx_slice.u_data jm_fifo$jm_flowctx_slice.u_end
flatten
blackbox A:keep_hierarchy
prep -top jm_flowctx_slice
memory_map
setundef -init -zero

[gate]
read_slang --keep-hierarchy --ignore-assertions --dir-prefix @MUTANT@/ -f @MUTANT@/rtl/common/macros/macros.f -f @MUTANT@/rtl/common/common.f -f @MUTANT@/rtl/flowctx/flowctx.f --top jm_flowctx_slice -G CFG=jm_pkg::JM_CFG_PROOF
hierarchy -top jm_flowctx_slice
setattr -mod -set keep_hierarchy 1 *
setattr -mod -unset keep_hierarchy jm_flowctx_slice jm_flowctx_data$jm_flowctx_slice.u_data jm_fifo$jm_flowctx_slice.u_end
flatten
blackbox A:keep_hierarchy
prep -top jm_flowctx_slice
memory_map
setundef -init -zero

[match jm_flowctx_slice]
gold-nomatch /(u_data\.)?end_(record|push)/
gate-nomatch /(u_data\.)?end_(record|push)/
gold-nomatch /u_end\.(in_data|in_valid|push)/
gate-nomatch /u_end\.(in_data|in_valid|push)/

[collect jm_flowctx_slice]
group /(.*)/ \1

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
xprop off
pin jm_flowctx_slice.u_end.g_flops.entry_q.0

# =============================================================================
# m34.eqy : bank register block against the m34 copy
# =============================================================================

# The row widens the address slice that is assigned to the 9-bit window
# offset, and the assignment drops the two added bits again. The block has
# no submodules and is compared whole at full size, the bits of each net
# forming one partition. Flops without a reset start at zero in both copies.

# SAT induction on the class table runs into the time-out, so PDR is the
# fallback for every partition.

[gold]
read_slang --keep-hierarchy --ignore-assertions --dir-prefix @ROOT@/ -f @ROOT@/rtl/common/common.f -f @ROOT@/rtl/csr/csr.f --top jm_csr_programs
hierarchy -top jm_csr_programs
prep -top jm_csr_programs
memory_map
setundef -init -zero

[gate]
read_slang --keep-hierarchy --ignore-assertions --dir-prefix @MUTANT@/ -f @MUTANT@/rtl/common/common.f -f @MUTANT@/rtl/csr/csr.f --top jm_csr_programs
hierarchy -top jm_csr_programs
prep -top jm_csr_programs
memory_map
setundef -init -zero

[collect jm_csr_programs]
group /(.*)/ \1

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
xprop off

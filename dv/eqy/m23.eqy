# ============================================================================
# m23.eqy  TCM bank against its M23 mutant
# ============================================================================

# Paths are taken from the repository root, where make runs eqy. The mutant
# copy is written by mutate.py from its row of the mutant table.

# The mutant selects past the top of the address register. The frontend
# rejects that select by default, so it is made a warning, and the bit past
# the top reads as undefined.

# The RAM wrapper is replaced by a register of its inputs, so the two designs
# are equal only if they drive the array alike.

# The codecs and the check-bit compare are the same on both sides. They are
# kept as black boxes, so their inputs are proved equal and their outputs are
# shared. Each of them has one parameter set in this bank, which the frontend
# gives to the box's ports.

[gold]
read_slang -D SYNTHESIS -Wno-error=range-oob rtl/hwd_pkg.sv rtl/hwd_secded_enc.sv rtl/hwd_secded_dec.sv rtl/hwd_tcm_check_cmp.sv rtl/hwd_tcm_bank.sv dv/eqy/hwd_ram_sp_box.sv --top hwd_tcm_bank --blackboxed-module hwd_secded_enc --blackboxed-module hwd_secded_dec --blackboxed-module hwd_tcm_check_cmp
prep -top hwd_tcm_bank

[gate]
read_slang -D SYNTHESIS -Wno-error=range-oob rtl/hwd_pkg.sv rtl/hwd_secded_enc.sv rtl/hwd_secded_dec.sv rtl/hwd_tcm_check_cmp.sv build/eqy/m23/hwd_tcm_bank.sv dv/eqy/hwd_ram_sp_box.sv --top hwd_tcm_bank --blackboxed-module hwd_secded_enc --blackboxed-module hwd_secded_dec --blackboxed-module hwd_tcm_check_cmp
prep -top hwd_tcm_bank

# Bits of one net
[collect hwd_tcm_bank]
join *

# Partitions are proved by SymbiYosys rather than by the built-in SAT
# strategy. That strategy starts from undefined register values and passes a
# bit whose original value is undefined, which let a deliberately different
# slice through in a trial run.

# The property-directed engine proves each partition for every depth, and
# takes less processor time than Yices over the many small partitions.
[strategy sby]
use sby
depth 10
engine abc pdr

# ============================================================================
# m31.eqy  Core port channel against its M31 mutant
# ============================================================================

# Paths are taken from the repository root, where make runs eqy. The mutant
# copy is written by mutate.py from its row of the mutant table.

# The mutant selects two bits past the top of the restore stage's data. The
# frontend rejects that select by default, so it is made a warning, and the
# bits past the top read as undefined.

# The region decoders, credit counters and presentation stages are the same
# on both sides and are kept as black boxes, compared at their pins.

[gold]
read_slang -D SYNTHESIS -Wno-error=range-oob rtl/hwd_pkg.sv rtl/hwd_region.sv rtl/hwd_chan_credit.sv rtl/hwd_chan_present.sv rtl/hwd_chan_port.sv --top hwd_chan_port
blackbox hwd_region hwd_chan_credit hwd_chan_present
prep -top hwd_chan_port

[gate]
read_slang -D SYNTHESIS -Wno-error=range-oob rtl/hwd_pkg.sv rtl/hwd_region.sv rtl/hwd_chan_credit.sv rtl/hwd_chan_present.sv build/eqy/m31/hwd_chan_port.sv --top hwd_chan_port
blackbox hwd_region hwd_chan_credit hwd_chan_present
prep -top hwd_chan_port

# Partitions are proved by SymbiYosys rather than by the built-in SAT
# strategy. That strategy starts from undefined register values and passes a
# bit whose original value is undefined, which could let a different slice
# through.
[strategy sby]
use sby
depth 10
engine smtbmc yices

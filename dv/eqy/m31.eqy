# ============================================================================
# m31.eqy  Core port channel against its M31 mutant
# ============================================================================

# Paths are taken from the repository root, where make runs eqy. The mutant
# copy is written by mutate.py from its row of the mutant table.

# The mutant selects two bits past the top of the restore stage's data. The
# frontend rejects that select by default, so it is made a warning, and the
# bits past the top read as undefined.

# The region decoders and credit counters are the same on both sides. They
# are kept as black boxes, so their inputs are proved equal and their outputs
# are shared. The presentation stages stay in the design because their three
# instances differ in width, and a box takes the port widths of one instance
# only.

[gold]
read_slang -D SYNTHESIS -Wno-error=range-oob rtl/hwd_pkg.sv rtl/hwd_region.sv rtl/hwd_chan_credit.sv rtl/hwd_chan_present.sv rtl/hwd_chan_port.sv --top hwd_chan_port --blackboxed-module hwd_region --blackboxed-module hwd_chan_credit
prep -top hwd_chan_port

[gate]
read_slang -D SYNTHESIS -Wno-error=range-oob rtl/hwd_pkg.sv rtl/hwd_region.sv rtl/hwd_chan_credit.sv rtl/hwd_chan_present.sv build/eqy/m31/hwd_chan_port.sv --top hwd_chan_port --blackboxed-module hwd_region --blackboxed-module hwd_chan_credit
prep -top hwd_chan_port

# Bits of one net
[collect hwd_chan_port]
join *

# Partitions are proved by SymbiYosys rather than by the built-in SAT
# strategy. That strategy starts from undefined register values and passes a
# bit whose original value is undefined, which could let a different slice
# through.

# The property-directed engine proves each partition for every depth, and
# takes less processor time than Yices over the many small partitions.
[strategy sby]
use sby
depth 10
engine abc pdr

# Factorized kernel against the direct form at 1-bit levels, 1-bit weights
# (-1 or 0) and 3-bit saturation, the widths at which the solver finishes in
# minutes. The Booth multiplier is proved on its own in mult.eqy. Run from the
# repository root.

[gold]
read_slang -D SYNTHESIS rtl/tio_pkg.sv formal/kernel/tio_kernel_ref.sv formal/kernel/gold.sv --top tio_kernel_proof
prep -top tio_kernel_proof
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS rtl/tio_pkg.sv rtl/tio_mult.sv rtl/tio_kernel_presum.sv rtl/tio_kernel_core.sv formal/kernel/gate.sv --top tio_kernel_proof
prep -top tio_kernel_proof
memory_map
opt_clean

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla

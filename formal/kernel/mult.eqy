# Booth multiplier against a behavioural multiplier, 8 x 6 bits with the
# product cut to 12 bits as the kernel cuts its own. Run from the repository
# root.

[gold]
read_slang -D SYNTHESIS formal/kernel/mult_gold.sv --top tio_mult_proof
prep -top tio_mult_proof

[gate]
read_slang -D SYNTHESIS rtl/tio_mult.sv formal/kernel/mult_gate.sv --top tio_mult_proof
prep -top tio_mult_proof

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla

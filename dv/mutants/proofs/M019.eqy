# M019: the RMAP offset no longer subtracts RMAP_BASE. Run from a folder
# holding the unchanged copy as gold/ and the mutant as gate/.

[gold]
read_slang -D SYNTHESIS gold/rtl/tio_pkg.sv gold/rtl/tio_csr.sv --top tio_csr
prep -top tio_csr
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS gate/rtl/tio_pkg.sv gate/rtl/tio_csr.sv --top tio_csr
prep -top tio_csr
memory_map
opt_clean

[strategy sat]
use sat
depth 2

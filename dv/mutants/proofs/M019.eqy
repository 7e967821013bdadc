# M019: the RMAP offset no longer subtracts RMAP_BASE. Run from a folder
# holding the unchanged copy as gold/ and the mutant as gate/.

# The register-file macros are black boxes on both sides, so their inputs are
# compared and their outputs are shared. The memory wrapper's range checks are
# left out because the reader does not take their cast.
[gold]
read_slang -D SYNTHESIS --ignore-assertions --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_32x46 gold/rtl/tio_pkg.sv gold/rtl/ram/models/tio_model_regfile.sv gold/rtl/ram/models/fakeregfile_128x64.sv gold/rtl/ram/models/fakeregfile_64x64.sv gold/rtl/ram/models/fakeregfile_32x46.sv gold/rtl/ram/tio_ram_1r1w.sv gold/rtl/tio_counters.sv gold/rtl/tio_csr.sv --top tio_csr
prep -top tio_csr
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --ignore-assertions --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_32x46 gate/rtl/tio_pkg.sv gate/rtl/ram/models/tio_model_regfile.sv gate/rtl/ram/models/fakeregfile_128x64.sv gate/rtl/ram/models/fakeregfile_64x64.sv gate/rtl/ram/models/fakeregfile_32x46.sv gate/rtl/ram/tio_ram_1r1w.sv gate/rtl/tio_counters.sv gate/rtl/tio_csr.sv --top tio_csr
prep -top tio_csr
memory_map
opt_clean

[strategy sat]
use sat
depth 2

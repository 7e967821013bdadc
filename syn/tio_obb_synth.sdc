# Tioga-OBB constraints for synthesis

source [file join [file dirname [info script]] tio_obb.sdc]

# The reset fans out to every control register and stays unbuffered until
# placement, so synthesis times the data pins only.
set_false_path -from [get_ports i_rst_n]

// Bound assertion checker of the misc and convert pipe (simulation only).
rtl/misc/ogv_misc_chk.sv
rtl/misc/ogv_misc_bind.sv

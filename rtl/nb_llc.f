rtl/nb_pkg.sv
rtl/nb_llc_slice.sv

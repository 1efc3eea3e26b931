`verilator_config
// unit names follow the mv_ prefix, not the file names of interface bundles
lint_off -rule DECLFILENAME -file "*/rtl/if/*"

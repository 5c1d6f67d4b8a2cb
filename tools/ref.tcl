# ============================================================================
# ref.tcl : equivalence reference of one module, without synthesis
# ============================================================================
# Words: file list, top module, output folder, then parameters as NAME=VALUE
lassign $argv file_list top out_dir
set parameters [lrange $argv 3 end]
file mkdir $out_dir

source [file join [file dirname [info script]] read.tcl]
write_reference -findings $out_dir/$top.ref.findings $out_dir/$top.ref.v

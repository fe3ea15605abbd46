`verilator_config
// The shared include files define more constants than the testbench uses
lint_off -rule UNUSEDPARAM -file "*rtl/include/*"
lint_off -rule UNUSEDPARAM -file "*dv/top/*"
// Status tasks return every field and tests read only some of them
lint_off -rule UNUSEDSIGNAL -file "*dv/top/*"
// Classes drive the interface through virtual interface handles, which lint does not follow
lint_off -rule UNDRIVEN -file "*dv/top/*"
// Testbench processes are procedural code, not flip-flops
lint_off -rule BLKSEQ -file "*dv/top/*"
// Constructor arguments carry the names of the members they set
lint_off -rule VARHIDDEN -file "*dv/top/*"
// Classes live in the testbench package file
lint_off -rule DECLFILENAME -file "*dv/top/*"
// Clock half periods come from plusargs at run time
lint_off -rule ZERODLY -file "*dv/top/bd_top_tb.sv"
// Byte counts and cycle counts mix int and longint on purpose
lint_off -rule WIDTHEXPAND -file "*dv/top/*"
lint_off -rule WIDTHTRUNC -file "*dv/top/*"
// Testbench counters start from their declared value and are then updated procedurally
lint_off -rule PROCASSINIT -file "*dv/top/*"
// The observer samples the decoder's reset synchronously, as a testbench process
lint_off -rule SYNCASYNCNET -file "*dv/top/bd_top_observer.sv"
// Share one model of the port between both instances, which shortens the C++ build
no_inline -module "bd_port"

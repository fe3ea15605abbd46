# Flatten one copy and free its RAMs
hierarchy -top bd_llr
proc
flatten
memory -nomap
memory_map
opt_clean
setundef -undriven -expose
expose w:*free_request

# Miter of the retry unit against a mutated copy

read_slang -f gold.f --top bd_llr
script prepare.ys
script correspond.ys
script reset.ys
rename bd_llr gold
design -stash gold

read_slang -f gate.f --top bd_llr
script prepare.ys
script correspond.ys
script reset.ys
rename bd_llr gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
write_rtlil miter.il

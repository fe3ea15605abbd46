[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_rtlil miter.il
prep -top miter

[files]
miter.il

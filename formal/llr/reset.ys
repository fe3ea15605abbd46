# Start from the reset state, with the registers that have no reset at zero
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -zinit -w
setundef -zero -init

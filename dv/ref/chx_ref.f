+incdir+dv/ref
dv/ref/chx_scoreboard.sv

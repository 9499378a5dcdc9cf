[gold]
# Both sides start from reset. x_last_reg and the run flag are left unmatched,
# so PDR can show that no pixel is taken before job_start loads x_last_reg.
read_slang -D ASG_BEHAVIOURAL_RAM -I gold/rtl --dir-prefix gold/ -f gold/rtl/asg.f --top asg_wr --keep-hierarchy
hierarchy -top asg_wr
blackbox *$* asg_wr_pack* %d asg_fifo* %d
flatten
setattr -set init 1'b0 w:run_reg
prep -top asg_wr
memory_map
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[gate]
read_slang -D ASG_BEHAVIOURAL_RAM -I gate/rtl --dir-prefix gate/ -f gate/rtl/asg.f --top asg_wr --keep-hierarchy
hierarchy -top asg_wr
blackbox *$* asg_wr_pack* %d asg_fifo* %d
flatten
setattr -set init 1'b0 w:run_reg
prep -top asg_wr
memory_map
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[match asg_wr]
gold-nomatch x_last_reg
gate-nomatch x_last_reg
gold-nomatch run_reg
gate-nomatch run_reg

# The pixel handshake reads s_out_ready, an output port. Amending keeps its
# logic, and with it the run flag, inside every partition that reads it.
[partition asg_wr]
amend s_out_ready

[strategy pdr]
use sby
engine abc pdr

[gold]
# Both sides start from reset. aw_tag_reg, the started flag and the counts of
# both burst queues are left unmatched, so PDR can show that the tag is
# reloaded from the packers' tag while the queues are still empty and no pass
# has started after a reset or clear.
read_slang -D ASG_BEHAVIOURAL_RAM -I gold/rtl --dir-prefix gold/ -f gold/rtl/asg.f --top asg_wr --keep-hierarchy
hierarchy -top asg_wr
blackbox *$* asg_wr_pack* %d asg_fifo* %d
flatten
setattr -set init 1'b0 w:aw_tag_reg
setattr -set init 4'b0000 w:g_plane*.u_bursts.count_reg
setattr -set init 1'b0 w:started_reg
prep -top asg_wr
memory_map
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[gate]
read_slang -D ASG_BEHAVIOURAL_RAM -I gate/rtl --dir-prefix gate/ -f gate/rtl/asg.f --top asg_wr --keep-hierarchy
hierarchy -top asg_wr
blackbox *$* asg_wr_pack* %d asg_fifo* %d
flatten
setattr -set init 1'b1 w:aw_tag_reg
setattr -set init 4'b0000 w:g_plane*.u_bursts.count_reg
setattr -set init 1'b0 w:started_reg
prep -top asg_wr
memory_map
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[match asg_wr]
gold-nomatch aw_tag_reg
gate-nomatch aw_tag_reg
gold-nomatch started_reg
gate-nomatch started_reg
gold-nomatch g_plane\[0\].u_bursts.count_reg
gate-nomatch g_plane\[0\].u_bursts.count_reg
gold-nomatch g_plane\[1\].u_bursts.count_reg
gate-nomatch g_plane\[1\].u_bursts.count_reg

[strategy pdr]
use sby
engine abc pdr

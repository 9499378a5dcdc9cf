[gold]
# The lookup stage is read by the Verilog front end, as for the labeller's
# proofs, and flattened in, as its first token register is the only
# reader of the front token. The front token and the slot's second-cycle flag
# are left unmatched, so the partition of that register holds both and can
# show that the token is always loaded in the cycle before it is taken.
read_verilog -sv -D ASG_BEHAVIOURAL_RAM -I gold/rtl gold/rtl/asg_spk_label_look.v
read_slang -Wno-error=undefined-param-override -D ASG_BEHAVIOURAL_RAM -I gold/rtl --top asg_spk_label --keep-hierarchy gold/rtl/asg_secded_enc.v gold/rtl/asg_secded_dec.v gold/rtl/asg_ram_array.v gold/rtl/asg_ram_read.v gold/rtl/asg_ram_1p.v gold/rtl/asg_ram_2p.v gold/rtl/asg_fifo.v gold/rtl/asg_spk_label_exec.v gold/rtl/asg_spk_label_fix.v gold/rtl/asg_spk_label_out.v gold/rtl/asg_spk_label_pool.v gold/rtl/asg_spk_label.v
hierarchy -top asg_spk_label
blackbox *$* *asg_spk_label_look* %d
flatten
setattr -set init 1'b0 w:run_b_reg
prep -top asg_spk_label
memory_map
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d w:slot_b %d

[gate]
read_verilog -sv -D ASG_BEHAVIOURAL_RAM -I gate/rtl gate/rtl/asg_spk_label_look.v
read_slang -Wno-error=undefined-param-override -D ASG_BEHAVIOURAL_RAM -I gate/rtl --top asg_spk_label --keep-hierarchy gate/rtl/asg_secded_enc.v gate/rtl/asg_secded_dec.v gate/rtl/asg_ram_array.v gate/rtl/asg_ram_read.v gate/rtl/asg_ram_1p.v gate/rtl/asg_ram_2p.v gate/rtl/asg_fifo.v gate/rtl/asg_spk_label_exec.v gate/rtl/asg_spk_label_fix.v gate/rtl/asg_spk_label_out.v gate/rtl/asg_spk_label_pool.v gate/rtl/asg_spk_label.v
hierarchy -top asg_spk_label
blackbox *$* *asg_spk_label_look* %d
flatten
setattr -set init 1'b0 w:run_b_reg
prep -top asg_spk_label
memory_map
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d w:slot_b %d

[match asg_spk_label]
gold-nomatch front_token_reg
gate-nomatch front_token_reg
gold-nomatch run_b_reg
gate-nomatch run_b_reg

# slot_b drives blackbox inputs, so it is a partition of its own. Amending it
# keeps its logic, and with it the unmatched slot flag, inside the partition of
# the first token register.
[partition asg_spk_label]
amend slot_b

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr

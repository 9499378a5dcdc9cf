[gold]
# The pick is proved at its largest size in the default build, the Q pick of
# the horizontal path (six candidates of 10 bits).
read_slang -I gold/rtl --top asg_sgm_pick -G CANDS=6 -G W=10 gold/rtl/asg_sgm_pick.v
prep -top asg_sgm_pick

[gate]
read_slang -I gate/rtl --top asg_sgm_pick -G CANDS=6 -G W=10 gate/rtl/asg_sgm_pick.v
prep -top asg_sgm_pick

# Only the entries a*CANDS+b of cand_le with a below b are read, so the other
# entries take part in no match.
[match asg_sgm_pick]
gold-nomatch cand_le
gate-nomatch cand_le

[strategy sat]
use sat
depth 2

[gold]
# Only register and port names are kept, so each partition runs from register to register.
read_slang -I gold/rtl --dir-prefix gold/ -f gold/rtl/asg.f --top asg_rcache_fill --keep-hierarchy
hierarchy -top asg_rcache_fill
prep -top asg_rcache_fill
memory_map
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[gate]
read_slang -I gate/rtl --dir-prefix gate/ -f gate/rtl/asg.f --top asg_rcache_fill --keep-hierarchy
hierarchy -top asg_rcache_fill
prep -top asg_rcache_fill
memory_map
opt_clean
rename -hide w:* t:*ff* %co:+[Q] w:* %i %d x:* %d

[strategy sat]
use sat
depth 5

# m017: reset value of w_bypass_q in fl_msh_buf, at the formal build
# both sides start from the state that one simulated reset cycle leaves; storage without reset
# starts at zero on both sides, and the read-collision x of the row model becomes 0 on both
[gold]
read_slang -D FORMAL -G BUILD=2 -I gold/rtl/include gold/rtl/lib/fl_ram_1r1w.v gold/rtl/fl_msh_buf.v --top fl_msh_buf
prep -top fl_msh_buf
memory_map
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w fl_msh_buf
setundef -zero -init

[gate]
read_slang -D FORMAL -G BUILD=2 -I gate/rtl/include gate/rtl/lib/fl_ram_1r1w.v gate/rtl/fl_msh_buf.v --top fl_msh_buf
prep -top fl_msh_buf
memory_map
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w fl_msh_buf
setundef -zero -init

# the flag and everything combinational that it feeds stay unmatched; w_valid_q (also named
# u_mbuf.wen) stays unmatched too, so that its reset value travels with the flag into each
# partition that reads them
[match *]
gold-nomatch w_bypass_q
gold-nomatch w_valid_q
gold-nomatch u_mbuf.wen
gold-nomatch w_old_row
gold-nomatch w_old_data
gold-nomatch w_old_mask
gold-nomatch w_new_*
gold-nomatch u_mbuf.wdata
gold-nomatch push_pos
gold-nomatch i
gate-nomatch w_bypass_q
gate-nomatch w_valid_q
gate-nomatch u_mbuf.wen
gate-nomatch w_old_row
gate-nomatch w_old_data
gate-nomatch w_old_mask
gate-nomatch w_new_*
gate-nomatch u_mbuf.wdata
gate-nomatch push_pos
gate-nomatch i

# one partition per matched name, cut at every other matched name
[collect *]
group * \1

[strategy induct]
use sby
engine smtbmc yices
depth 2

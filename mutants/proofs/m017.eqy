# m017: reset value of w_bypass_q in fl_msh_buf, at the formal build
# both sides start from their reset state, which one simulated reset cycle writes into the
# registers' initial values; w_bypass_q and w_valid_q and the merge nets that w_bypass_q feeds
# are left unmatched, so they are compared only through the registers and ports they reach
[gold]
read_slang -D FORMAL -G BUILD=2 -I gold/rtl/include gold/rtl/lib/fl_ram_1r1w.v gold/rtl/fl_msh_buf.v --top fl_msh_buf
prep -top fl_msh_buf
memory_map
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w fl_msh_buf

[gate]
read_slang -D FORMAL -G BUILD=2 -I gate/rtl/include gate/rtl/lib/fl_ram_1r1w.v gate/rtl/fl_msh_buf.v --top fl_msh_buf
prep -top fl_msh_buf
memory_map
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w fl_msh_buf

[match *]
gold-nomatch w_bypass_q
gold-nomatch w_valid_q
gold-nomatch w_old_row
gold-nomatch w_old_data
gold-nomatch w_old_mask
gold-nomatch w_new_*
gold-nomatch u_mbuf.wdata
gate-nomatch w_bypass_q
gate-nomatch w_valid_q
gate-nomatch w_old_row
gate-nomatch w_old_data
gate-nomatch w_old_mask
gate-nomatch w_new_*
gate-nomatch u_mbuf.wdata

[collect *]
group *

[strategy seq]
use sby
engine abc pdr

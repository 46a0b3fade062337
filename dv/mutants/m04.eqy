# The feed state and every net it drives stay unmatched, so each partition that reads them holds
# the feed logic of both sides. feed_index is read only while feeding, and only a commit starts
# a feed and reloads it, so its reset value is never seen.
[match *]
gold-nomatch feeding
gate-nomatch feeding
gold-nomatch feed_*
gate-nomatch feed_*
gold-nomatch capture_*
gate-nomatch capture_*
gold-nomatch commit
gate-nomatch commit
gold-nomatch edit_pop
gate-nomatch edit_pop


# Both sides start from their reset state, because the claim holds only after a reset. The
# matched registers stay cut points whatever their start.
[script]
sim -clock tx_clk -resetn tx_rst_n -rstlen 1 -n 1 -w

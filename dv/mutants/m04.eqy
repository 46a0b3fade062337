# The feed state and every net it drives stay unmatched, so each partition that reads them holds
# the feed logic of both sides. feed_index is read only while feeding, and only a commit starts
# a feed and reloads it, so its reset value is never seen.
[match *]
gold-nomatch feed_*
gate-nomatch feed_*
gold-nomatch capture_*
gate-nomatch capture_*
gold-nomatch commit
gate-nomatch commit
gold-nomatch edit_pop
gate-nomatch edit_pop


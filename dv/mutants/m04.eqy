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

# The correctionField registers of the four contexts hold 256 bits, and in one partition with
# the feed logic of both sides pdr had not closed them after 28 minutes. They are split into
# single bits here and joined again below by byte lane.
splitnets w:ctx_field
splitcells w:ctx_field* %ci1

# One partition per byte lane of the field, with that lane of all four contexts, because the four
# share the lane's capture bits
[collect *]
group /ctx_field\[(0|1|2|3|4|5|6|7|64|65|66|67|68|69|70|71|128|129|130|131|132|133|134|135|192|193|194|195|196|197|198|199)\]/
group /ctx_field\[(8|9|10|11|12|13|14|15|72|73|74|75|76|77|78|79|136|137|138|139|140|141|142|143|200|201|202|203|204|205|206|207)\]/
group /ctx_field\[(16|17|18|19|20|21|22|23|80|81|82|83|84|85|86|87|144|145|146|147|148|149|150|151|208|209|210|211|212|213|214|215)\]/
group /ctx_field\[(24|25|26|27|28|29|30|31|88|89|90|91|92|93|94|95|152|153|154|155|156|157|158|159|216|217|218|219|220|221|222|223)\]/
group /ctx_field\[(32|33|34|35|36|37|38|39|96|97|98|99|100|101|102|103|160|161|162|163|164|165|166|167|224|225|226|227|228|229|230|231)\]/
group /ctx_field\[(40|41|42|43|44|45|46|47|104|105|106|107|108|109|110|111|168|169|170|171|172|173|174|175|232|233|234|235|236|237|238|239)\]/
group /ctx_field\[(48|49|50|51|52|53|54|55|112|113|114|115|116|117|118|119|176|177|178|179|180|181|182|183|240|241|242|243|244|245|246|247)\]/
group /ctx_field\[(56|57|58|59|60|61|62|63|120|121|122|123|124|125|126|127|184|185|186|187|188|189|190|191|248|249|250|251|252|253|254|255)\]/

tq_link_pair.v
tq_link_match.v
tq_link_muon.v
tq_link_elec.v
tq_link_tree.v
tq_link_sum.v
tq_link.v

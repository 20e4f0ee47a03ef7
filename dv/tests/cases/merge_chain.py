def build(sc):
    # 200, 180, 160 in one column: the 180 merges into the 200, the 160 stays a seed
    for row, et in ((4, 200), (6, 180), (8, 160)):
        sc.deposit(12, row, 10, et)
    # a secondary in the row below, owned by the seed above it
    sc.deposit(13, 7, 20, 150)
    sc.deposit(13, 9, 21, 120)
    sc.deposit(13, 8, 20, 30)
    # a halo maximum vetoes a core one
    sc.deposit(14, 2, 15, 250)
    sc.deposit(14, 4, 16, 100)
    # eight maxima in a chain, 200 down to 130 between rows 4 and 6: the 130 outlasts the six
    # passes and is kept as a seed, where one-at-a-time resolution would merge it into the 140
    for index in range(8):
        sc.deposit(15, 4 + 2 * (index % 2), 10 + index, 200 - 10 * index)
    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(15)

    def chain(model):
        sent = model.crossing(12).result.sent
        assert [(c.row, c.raw_et, c.merged) for c in sent] == [(4, 380, True), (8, 160, False)]
        sent = model.crossing(13).result.sent
        assert [(c.row, c.col, c.raw_et, c.merged) for c in sent] == [(7, 20, 300, True)], sent
        result = model.crossing(14).result
        assert result.seeds == 0 and result.unmerged == 1
        sent = model.crossing(15).result.sent
        assert [(c.row, c.col, c.raw_et, c.merged) for c in sent] == [
            (4, 10, 390, True), (4, 12, 350, True), (4, 14, 310, True), (4, 16, 140, False),
            (6, 17, 130, False)], sent

    sc.check(chain)

class tb_scoreboard;
  // lowest table version a newly accepted request may see
  int version_floor;

  // instance whose ports this scoreboard watches, as the model numbers it
  int instance_index;
  longint fences_checked;
  longint stale_count;

  longint checked;
  longint status_count[4];
  longint implicit_count;

  // mismatches grouped by the fields that differ
  int explained;
  longint mismatch_count[string];
  string mismatch_example[string];

  function new();
    version_floor = 0;
    instance_index = 0;
    fences_checked = 0;
    stale_count = 0;
    checked = 0;
    implicit_count = 0;
    explained = 0;
    foreach (status_count[i]) status_count[i] = 0;
  endfunction

  function bit same(core_resp_t expected, core_resp_t seen);
    return expected == seen;
  endfunction

  function string differences(core_resp_t expected, core_resp_t seen);
    string fields = "";
    if (expected.status != seen.status) fields = {fields, " status"};
    if (expected.cause != seen.cause) fields = {fields, " cause"};
    if (expected.ppn != seen.ppn) fields = {fields, " ppn"};
    if (expected.size != seen.size) fields = {fields, " size"};
    if (expected.perm != seen.perm) fields = {fields, " perm"};
    if (expected.pbmt != seen.pbmt) fields = {fields, " pbmt"};
    if (expected.implicit_access != seen.implicit_access) fields = {fields, " implicit"};
    if (expected.gpa[GPA_W-1:0] != seen.gpa[GPA_W-1:0]) fields = {fields, " gpa"};
    else if (expected.gpa != seen.gpa) fields = {fields, " gpa above bit 49"};
    if (expected.id != seen.id) fields = {fields, " id"};
    return fields;
  endfunction

  // a fence enters the model at its handshake, so changes made before it are covered
  function void accept(tb_item item);
    if (item.req.op != OP_TRANSLATE)
      item.fence_id = dkt_dpi_fence_issue(
          instance_index, pack_request(item.req), item.accept_cycle
      );
  endfunction

  function void check(tb_item item, core_resp_t resp);
    core_resp_t expected;
    response_bits_t expected_bits;
    int result;
    int version;

    item.resp = resp;
    item.answered = 1'b1;
    checked++;

    if (item.req.op != OP_TRANSLATE) begin
      expected = '0;
      expected.id = item.req.id;
      fences_checked++;
      dkt_dpi_fence_answer(item.fence_id, item.answer_cycle);
      if (!same(expected, resp))
        tb_log::error($sformatf(
                      "core %0d %s fence: expected %s, seen %s",
                      item.core,
                      item.name,
                      describe_response(
                          expected
                      ),
                      describe_response(
                          resp
                      )
                      ));
      return;
    end

    result = dkt_dpi_check(
        instance_index,
        pack_request(
            item.req
        ),
        item.accept_cycle,
        item.answer_cycle,
        pack_response(
            resp
        ),
        expected_bits,
        version
    );
    expected = unpack_response(expected_bits, item.req.id);
    item.seen_version = version;
    if (result != 1) begin
      string fields = differences(expected, resp);
      if (result < 0) begin
        fields = {" stale after fence", fields};
        stale_count++;
      end
      if (!mismatch_count.exists(fields)) begin
        mismatch_count[fields]   = 0;
        mismatch_example[fields] = $sformatf("core %0d %s", item.core, item.name);
      end
      mismatch_count[fields]++;
      tb_log::error($sformatf(
                    "core %0d %s%s: %s\n  accepted in cycle %0d, answered in cycle %0d\n  expected %s\n  seen     %s",
                    item.core,
                    item.name,
                    result < 0 ? $sformatf(
                        ": stale translation, it matches table version %0d, which a fence bound on it replaced",
                        version
                    ) : "",
                    describe_request(
                        item.req
                    ),
                    item.accept_cycle,
                    item.answer_cycle,
                    describe_response(
                        expected
                    ),
                    describe_response(
                        resp
                    )
                    ));
      if (explained < 8) begin
        explained++;
        dkt_dpi_explain(pack_request(item.req), dkt_dpi_version());
      end
    end
    if (item.has_intent && expected.status != item.intent)
      tb_log::error($sformatf(
                    "core %0d %s: the model gives %s where the case is built for %s",
                    item.core,
                    item.name,
                    expected.status.name(),
                    item.intent.name()
                    ));

    status_count[expected.status]++;
    if (expected.implicit_access) implicit_count++;
  endfunction

  function void report();
    tb_log::info($sformatf(
                 "checked %0d responses: ok %0d page fault %0d guest-page fault %0d (implicit %0d) access fault %0d",
                 checked,
                 status_count[RESP_OK],
                 status_count[RESP_PAGE_FAULT],
                 status_count[RESP_GUEST_PAGE_FAULT],
                 implicit_count,
                 status_count[RESP_ACCESS_FAULT]
                 ));
    if (fences_checked != 0)
      tb_log::info($sformatf(
                   "%0d fences answered, %0d table changes, %0d left without a covering fence",
                   fences_checked,
                   dkt_dpi_version(),
                   dkt_dpi_uncovered()
                   ));
    foreach (mismatch_count[fields])
    tb_log::info(
        $sformatf(
        "%0d mismatches in%s, first %s", mismatch_count[fields], fields, mismatch_example[fields]));
  endfunction
endclass

function automatic int parent_of(int node);
  foreach (LINK_CHILD[l]) if (LINK_CHILD[l] == node) return LINK_PARENT[l];
  return -1;
endfunction

function automatic bit in_subtree(int node, int top);
  int current = node;
  while (current >= 0) begin
    if (current == top) return 1'b1;
    current = parent_of(current);
  end
  return 1'b0;
endfunction

// link below from on the way to node, -1 when there is none
function automatic int link_toward(int from, int node);
  foreach (LINK_PARENT[l]) if (LINK_PARENT[l] == from && in_subtree(node, LINK_CHILD[l])) return l;
  return -1;
endfunction

// link whose child is the node, -1 at the root
function automatic int link_above(int node);
  foreach (LINK_CHILD[l]) if (LINK_CHILD[l] == node) return l;
  return -1;
endfunction

function automatic string msg_name(sdn_msg_e msg);
  case (msg)
    SDN_MSG_REQUEST: return "request";
    SDN_MSG_APPLY: return "apply";
    SDN_MSG_ACK: return "ack";
    SDN_MSG_DONE: return "done";
    SDN_MSG_HOLD: return "hold";
    default: return "undefined message";
  endcase
endfunction

function automatic string describe_flit(sdn_flit_t flit);
  return $sformatf(
      "%s origin %0d tag %0d op %s virt %0d rs1_x0 %0d rs2_x0 %0d vmid %0d rs2 %h page %h hold %0d",
      msg_name(
          flit.msg
      ),
      flit.origin,
      flit.tag,
      flit.op.name(),
      flit.virt,
      flit.rs1_x0,
      flit.rs2_x0,
      flit.vmid,
      flit.rs2,
      flit.page,
      flit.hold
  );
endfunction

// the fence fields a request or apply carries
function automatic bit same_fence(sdn_flit_t a, sdn_flit_t b);
  return a.origin == b.origin && a.tag == b.tag && a.op == b.op && a.virt == b.virt &&
      a.rs1_x0 == b.rs1_x0 && a.rs2_x0 == b.rs2_x0 && a.vmid == b.vmid && a.rs2 == b.rs2 &&
      a.page == b.page;
endfunction

function automatic logic [GPPN_W-1:0] fence_page(core_req_t req);
  return req.op == OP_HFENCE_GVMA ? req.rs1[47:10] : req.rs1[49:12];
endfunction

function automatic bit flit_carries(sdn_flit_t flit, core_req_t req);
  return flit.op == req.op && flit.virt == req.virt && flit.rs1_x0 == req.rs1_x0 &&
      flit.rs2_x0 == req.rs2_x0 && flit.vmid == req.hgatp.id[VMID_W-1:0] && flit.rs2 == req.rs2 &&
      (req.rs1_x0 || flit.page == fence_page(req));
endfunction

// one direction of one link: credits, message classes and directions
class tb_link_monitor;
  string name;
  bit upward;
  int in_flight[SDN_CLASSES];
  int held[SDN_CLASSES];
  bit response_taken;
  longint flits[SDN_CLASSES];
  int peak[SDN_CLASSES];
  longint starved_cycles[SDN_CLASSES];
  sdn_flit_t on_way[SDN_CLASSES][$];
  longint on_way_cycle[SDN_CLASSES][$];
  int transit_min[SDN_CLASSES];
  int transit_max[SDN_CLASSES];

  function new(string label, bit up);
    name   = label;
    upward = up;
    foreach (flits[c]) begin
      flits[c] = 0;
      peak[c] = 0;
      starved_cycles[c] = 0;
    end
    clear_transit();
    reset();
  endfunction

  function void reset();
    foreach (in_flight[c]) begin
      in_flight[c] = 0;
      held[c] = 0;
      on_way[c].delete();
      on_way_cycle[c].delete();
    end
    response_taken = 1'b0;
  endfunction

  function void clear_transit();
    foreach (transit_min[c]) begin
      transit_min[c] = -1;
      transit_max[c] = -1;
    end
  endfunction

  // Both ends are checked against the counts left by the previous cycle, because flit and credit
  // outputs are registered, so a credit pays for flits from the cycle after it reaches the sender.
  // valid and flit leave the sender and valid_rx and flit_rx reach the receiver, after the flit
  // line when one is on. credit_rx leaves the receiver, and credit_tx reaches the sender after the
  // credit delay line.
  function void sample (longint cycle, logic valid, sdn_flit_t flit, logic valid_rx,
                        sdn_flit_t flit_rx, logic [SDN_CLASSES-1:0] credit_rx,
                        logic [SDN_CLASSES-1:0] credit_tx);
    int flit_class = -1;
    int arrived_class = -1;

    // response credit one cycle after its flit
    if (response_taken && !credit_rx[CLASS_RESPONSE])
      tb_log::error($sformatf(
                    "%s: no response-class credit in cycle %0d for the flit of cycle %0d",
                    name,
                    cycle,
                    cycle - 1
                    ));
    if (!response_taken && credit_rx[CLASS_RESPONSE])
      tb_log::error($sformatf(
                    "%s: response-class credit in cycle %0d without a response-class flit in cycle %0d",
                    name,
                    cycle,
                    cycle - 1
                    ));

    // credits leaving the receiver
    if (credit_rx[CLASS_REQUEST] && held[CLASS_REQUEST] == 0)
      tb_log::error($sformatf(
                    "%s: receiver returned a request-class credit in cycle %0d that it did not hold",
                    name,
                    cycle
                    ));
    foreach (held[c]) if (credit_rx[c] && held[c] > 0) held[c]--;

    // flit against the credits the sender held
    if (valid) begin
      bit allowed = flit.msg == SDN_MSG_HOLD || (upward ? flit.msg inside {SDN_MSG_REQUEST, SDN_MSG_ACK} :
          flit.msg inside {SDN_MSG_APPLY, SDN_MSG_DONE});
      flit_class = is_request_class(flit.msg) ? CLASS_REQUEST : CLASS_RESPONSE;
      if (!allowed)
        tb_log::error(
            $sformatf(
            "%s: %s sent in the wrong direction: %s", name, msg_name(flit.msg), describe_flit(flit)
            ));
      if (flit.reserved != '0)
        tb_log::error($sformatf(
                      "%s: reserved bits %h set in %s", name, flit.reserved, describe_flit(flit)));
      if (in_flight[flit_class] >= SDN_CREDITS)
        tb_log::error($sformatf(
                      "%s: class %0d flit in cycle %0d without a credit, %0d flits in flight",
                      name,
                      flit_class,
                      cycle,
                      in_flight[flit_class]
                      ));
      flits[flit_class]++;
      on_way[flit_class].push_back(flit);
      on_way_cycle[flit_class].push_back(cycle);
    end

    // flits reaching the receiver, each the oldest of its class still on its way
    if (valid_rx) begin
      arrived_class = is_request_class(flit_rx.msg) ? CLASS_REQUEST : CLASS_RESPONSE;
      if (on_way[arrived_class].size() == 0) begin
        tb_log::error($sformatf(
                      "%s: %s reached the receiver in cycle %0d and was never sent",
                      name,
                      describe_flit(
                          flit_rx
                      ),
                      cycle
                      ));
      end else begin
        sdn_flit_t oldest = on_way[arrived_class].pop_front();
        int transit = int'(cycle - on_way_cycle[arrived_class].pop_front());
        if (flit_rx != oldest)
          tb_log::error($sformatf(
                        "%s: %s reached the receiver in cycle %0d ahead of %s, sent %0d cycles earlier",
                        name,
                        describe_flit(
                            flit_rx
                        ),
                        cycle,
                        describe_flit(
                            oldest
                        ),
                        transit
                        ));
        if (transit_min[arrived_class] < 0 || transit < transit_min[arrived_class])
          transit_min[arrived_class] = transit;
        if (transit > transit_max[arrived_class]) transit_max[arrived_class] = transit;
      end
      held[arrived_class]++;
    end
    response_taken = arrived_class == CLASS_RESPONSE;

    foreach (on_way[c])
    if (on_way[c].size() > 0 && cycle - on_way_cycle[c][0] > longint'(LINK_MAX_TRANSIT)) begin
      tb_log::error($sformatf(
                    "%s: %s sent in cycle %0d did not reach the receiver within %0d cycles",
                    name,
                    describe_flit(
                        on_way[c][0]
                    ),
                    on_way_cycle[c][0],
                    LINK_MAX_TRANSIT
                    ));
      void'(on_way[c].pop_front());
      void'(on_way_cycle[c].pop_front());
    end

    // credits reaching the sender
    for (int c = 0; c < SDN_CLASSES; c++) begin
      if (credit_tx[c] && in_flight[c] == 0)
        tb_log::error($sformatf(
                      "%s: class %0d credit reached the sender in cycle %0d with no flit outstanding",
                      name,
                      c,
                      cycle
                      ));
      if (credit_tx[c] && in_flight[c] > 0) in_flight[c]--;
      if (c == flit_class) in_flight[c]++;
      if (in_flight[c] > peak[c]) peak[c] = in_flight[c];
      if (in_flight[c] >= SDN_CREDITS) starved_cycles[c]++;
    end
  endfunction

  function bit quiet();
    foreach (in_flight[c])
    if (in_flight[c] != 0 || held[c] != 0 || on_way[c].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function string summary();
    return $sformatf(
        "%s: %0d request and %0d response flits, peak in flight %0d and %0d, %0d and %0d cycles out of credit",
        name,
        flits[CLASS_REQUEST],
        flits[CLASS_RESPONSE],
        peak[CLASS_REQUEST],
        peak[CLASS_RESPONSE],
        starved_cycles[CLASS_REQUEST],
        starved_cycles[CLASS_RESPONSE]
    );
  endfunction
endclass

// one broadcast fence as seen on the links
class tb_bcast;
  int origin;
  int tag;
  sdn_flit_t flit;
  tb_item item;
  int order;
  bit answered;
  longint first_cycle;
  longint answer_cycle;
  longint request_cycle[NUM_LINKS];
  longint apply_cycle[NUM_LINKS];
  longint ack_cycle[NUM_LINKS];
  longint done_cycle[NUM_LINKS];
  longint request_arrived[NUM_LINKS];
  longint apply_arrived[NUM_LINKS];
  longint ack_arrived[NUM_LINKS];
  longint done_arrived[NUM_LINKS];

  function new(sdn_flit_t first, tb_item fence);
    origin = int'(first.origin);
    tag = int'(first.tag);
    flit = first;
    item = fence;
    order = -1;
    answered = 1'b0;
    first_cycle = -1;
    answer_cycle = -1;
    foreach (request_cycle[l]) begin
      request_cycle[l] = -1;
      apply_cycle[l] = -1;
      ack_cycle[l] = -1;
      done_cycle[l] = -1;
      request_arrived[l] = -1;
      apply_arrived[l] = -1;
      ack_arrived[l] = -1;
      done_arrived[l] = -1;
    end
  endfunction

  function string name();
    return $sformatf("fence origin %0d tag %0d", origin, tag);
  endfunction
endclass

// order rules across the links of the tree
// The cycles of a flit are kept at both ends of its link. Rules about sending use the cycle in
// which the flit left its sender, and rules about what a node has received use its arrival.
// A tag is free again once the origin may answer: below the root when the done reaches the origin,
// at the root when both children have acked. The done of a root fence can still be on its way
// down when the tag returns, so flits are matched to the oldest fence of their origin and tag that
// is waiting for that flit on that link, never by origin and tag alone.
class tb_tree_protocol;
  tb_bcast fences[$];
  tb_bcast root_order[$];
  tb_bcast applies[NUM_LINKS][$];
  int acked[NUM_LINKS];
  int last_done[NUM_LINKS];
  bit hold_level[NUM_LINKS][2];
  longint hold_cycle[NUM_LINKS][2][$];
  bit hold_value[NUM_LINKS][2][$];
  longint hold_arrived[NUM_LINKS][2][$];
  longint holds_raised;
  tb_item issued[NUM_INSTANCES][$];
  longint answered_count;

  function new();
    answered_count = 0;
    holds_raised   = 0;
    reset();
  endfunction

  // every fence, tag and hold is dropped by a reset of the tree
  function void reset();
    fences.delete();
    root_order.delete();
    foreach (applies[l]) begin
      applies[l].delete();
      acked[l] = 0;
      last_done[l] = -1;
      for (int d = 0; d < 2; d++) begin
        hold_level[l][d] = 1'b0;
        hold_cycle[l][d].delete();
        hold_value[l][d].delete();
        hold_arrived[l][d].delete();
      end
    end
    foreach (issued[i]) issued[i].delete();
  endfunction

  function bit same_tag(tb_bcast fence, sdn_flit_t flit);
    return fence.origin == int'(flit.origin) && fence.tag == int'(flit.tag);
  endfunction

  function void fence_accepted(int node, tb_item item);
    issued[node].push_back(item);
  endfunction

  // the tag must be free at the origin before a new fence takes it
  function void check_tag_free(int link, sdn_flit_t flit, longint cycle);
    int origin = int'(flit.origin);
    int above = link_above(origin);
    foreach (fences[f]) begin
      bit busy = 1'b0;
      if (!same_tag(fences[f], flit)) continue;
      if (above >= 0)
        busy = fences[f].done_arrived[above] < 0 || fences[f].done_arrived[above] >= cycle;
      else
        foreach (LINK_PARENT[l])
        if (LINK_PARENT[l] == origin &&
            (fences[f].ack_arrived[l] < 0 || fences[f].ack_arrived[l] >= cycle))
          busy = 1'b1;
      if (busy)
        tb_log::error($sformatf(
                      "link %0d cycle %0d: tag %0d of origin %0d reused while %s is outstanding (first sent in cycle %0d)",
                      link,
                      cycle,
                      flit.tag,
                      origin,
                      fences[f].name(),
                      fences[f].first_cycle
                      ));
    end
  endfunction

  // the fence of the origin's core that this first flit carries
  function tb_bcast open_fence(int link, sdn_flit_t flit, longint cycle);
    int origin = int'(flit.origin);
    tb_bcast fence;
    if (origin >= NUM_INSTANCES) begin
      tb_log::error($sformatf(
                    "link %0d: origin %0d is no instance: %s", link, origin, describe_flit(flit)));
      return null;
    end
    check_tag_free(link, flit, cycle);
    foreach (issued[origin][i]) begin
      if (flit_carries(flit, issued[origin][i].req)) begin
        fence = new(flit, issued[origin][i]);
        fence.first_cycle = cycle;
        issued[origin].delete(i);
        fences.push_back(fence);
        return fence;
      end
    end
    tb_log::error($sformatf(
                  "link %0d cycle %0d: %s matches no broadcast fence accepted at instance %0d",
                  link,
                  cycle,
                  describe_flit(
                      flit
                  ),
                  origin
                  ));
    return null;
  endfunction

  function void no_fence(int link, sdn_flit_t flit, longint cycle, string waiting);
    tb_log::error($sformatf(
                  "link %0d cycle %0d: %s while no fence of that origin and tag %s",
                  link,
                  cycle,
                  describe_flit(
                      flit
                  ),
                  waiting
                  ));
  endfunction

  function void flit(int link, bit upward, sdn_flit_t flit, longint cycle);
    tb_bcast fence;
    int parent = LINK_PARENT[link];
    int child = LINK_CHILD[link];
    sdn_flit_t fields = flit;
    fields.msg = SDN_MSG_REQUEST;
    fields.origin = '0;
    fields.tag = '0;
    if (flit.msg == SDN_MSG_HOLD) begin
      fields.hold = 1'b0;
      if (int'(flit.origin) != (upward ? child : parent))
        tb_log::error($sformatf(
                      "link %0d: hold carries origin %0d, sent by instance %0d",
                      link,
                      flit.origin,
                      upward ? child : parent
                      ));
      if (fields != '0)
        tb_log::error(
            $sformatf(
            "link %0d: hold with fields other than its level set: %s", link, describe_flit(flit)));
      if (flit.hold == hold_level[link][upward])
        tb_log::error($sformatf(
                      "link %0d cycle %0d: hold message that does not change the hold (%0d)",
                      link,
                      cycle,
                      flit.hold
                      ));
      hold_level[link][upward] = flit.hold;
      hold_cycle[link][upward].push_back(cycle);
      hold_value[link][upward].push_back(flit.hold);
      if (flit.hold) holds_raised++;
      return;
    end
    if (flit.hold)
      tb_log::error($sformatf("link %0d: hold bit set in %s", link, describe_flit(flit)));
    if ((flit.msg == SDN_MSG_ACK || flit.msg == SDN_MSG_DONE) && fields != '0)
      tb_log::error($sformatf(
                    "link %0d: %s carries more than origin and tag: %s",
                    link,
                    msg_name(
                        flit.msg
                    ),
                    describe_flit(
                        flit
                    )
                    ));
    case (flit.msg)
      SDN_MSG_REQUEST: begin
        if (!upward) return;
        if (!in_subtree(int'(flit.origin), child))
          tb_log::error($sformatf(
                        "link %0d: request of origin %0d from instance %0d, which is not above it",
                        link,
                        flit.origin,
                        child
                        ));
        if (int'(flit.origin) == child) begin
          fence = open_fence(link, flit, cycle);
        end else begin
          int below = link_toward(child, int'(flit.origin));
          fence = null;
          foreach (fences[f])
          if (fence == null && same_tag(
                  fences[f], flit
              ) && below >= 0 && fences[f].request_cycle[below] >= 0 &&
                  fences[f].request_cycle[link] < 0)
            fence = fences[f];
          if (fence == null) begin
            no_fence(link, flit, cycle, "arrived at the sender to be forwarded");
            return;
          end
          if (fence.request_arrived[below] < 0 || fence.request_arrived[below] >= cycle)
            tb_log::error(
                $sformatf(
                "link %0d cycle %0d: %s forwarded before it arrived", link, cycle, fence.name()));
        end
        if (fence == null) return;
        if (!same_fence(fence.flit, flit))
          tb_log::error($sformatf(
                        "link %0d: request differs from the fence it forwards: %s, first seen %s",
                        link,
                        describe_flit(
                            flit
                        ),
                        describe_flit(
                            fence.flit
                        )
                        ));
        fence.request_cycle[link] = cycle;
      end

      SDN_MSG_APPLY: begin
        if (upward) return;
        fence = null;
        if (parent == ROOT_INSTANCE) begin
          int top = link_toward(ROOT_INSTANCE, int'(flit.origin));
          // a root fence has no request, its apply to the other child opens it
          foreach (fences[f])
          if (fence == null && same_tag(
                  fences[f], flit
              ) && fences[f].apply_cycle[link] < 0 &&
                  (top >= 0 ? fences[f].request_cycle[top] >= 0 : fences[f].order >= 0))
            fence = fences[f];
          if (fence == null && top < 0) fence = open_fence(link, flit, cycle);
          else if (fence == null) begin
            no_fence(link, flit, cycle, "reached the root");
            return;
          end
          if (fence == null) return;
          if (top >= 0 && (fence.request_arrived[top] < 0 || fence.request_arrived[top] >= cycle))
            tb_log::error($sformatf(
                          "link %0d cycle %0d: %s applied before its request reached the root",
                          link,
                          cycle,
                          fence.name()
                          ));
          if (fence.order < 0) begin
            fence.order = root_order.size();
            root_order.push_back(fence);
          end
        end else begin
          int above = link_above(parent);
          foreach (fences[f])
          if (fence == null && same_tag(
                  fences[f], flit
              ) && fences[f].apply_cycle[above] >= 0 && fences[f].apply_cycle[link] < 0)
            fence = fences[f];
          if (fence == null) begin
            no_fence(link, flit, cycle, $sformatf("was applied at instance %0d", parent));
            return;
          end
          if (fence.apply_arrived[above] < 0 || fence.apply_arrived[above] >= cycle)
            tb_log::error($sformatf(
                          "link %0d cycle %0d: %s forwarded before it reached instance %0d",
                          link,
                          cycle,
                          fence.name(),
                          parent
                          ));
        end
        if (!same_fence(fence.flit, flit))
          tb_log::error($sformatf(
                        "link %0d: apply differs from its request: %s, requested %s",
                        link,
                        describe_flit(
                            flit
                        ),
                        describe_flit(
                            fence.flit
                        )
                        ));
        if (fence.order != applies[link].size())
          tb_log::error($sformatf(
                        "link %0d: %s sent as apply %0d, the root ordered it %0d",
                        link,
                        fence.name(),
                        applies[link].size(),
                        fence.order
                        ));
        foreach (LINK_PARENT[l])
        if (l != link && LINK_PARENT[l] == parent && fence.apply_cycle[l] >= 0 &&
            fence.apply_cycle[l] != cycle)
          tb_log::error($sformatf(
                        "instance %0d sent the apply of %s to its children in cycles %0d and %0d",
                        parent,
                        fence.name(),
                        fence.apply_cycle[l],
                        cycle
                        ));
        fence.apply_cycle[link] = cycle;
        applies[link].push_back(fence);
      end

      SDN_MSG_ACK: begin
        if (!upward) return;
        if (acked[link] >= applies[link].size()) begin
          tb_log::error($sformatf("link %0d cycle %0d: ack with no apply outstanding", link, cycle
                        ));
          return;
        end
        fence = applies[link][acked[link]];
        acked[link]++;
        fence.ack_cycle[link] = cycle;
        if (!same_tag(fence, flit))
          tb_log::error($sformatf(
                        "link %0d cycle %0d: ack names origin %0d tag %0d, the oldest apply is %s",
                        link,
                        cycle,
                        flit.origin,
                        flit.tag,
                        fence.name()
                        ));
        foreach (LINK_PARENT[l])
        if (LINK_PARENT[l] == child && (fence.ack_arrived[l] < 0 || fence.ack_arrived[l] >= cycle))
          tb_log::error($sformatf(
                        "link %0d cycle %0d: instance %0d acked %s before its child %0d",
                        link,
                        cycle,
                        child,
                        fence.name(),
                        LINK_CHILD[l]
                        ));
      end

      SDN_MSG_DONE: begin
        if (upward) return;
        fence = null;
        foreach (fences[f])
        if (fence == null && same_tag(
                fences[f], flit
            ) && fences[f].apply_cycle[link] >= 0 && fences[f].done_cycle[link] < 0)
          fence = fences[f];
        if (fence == null) begin
          no_fence(link, flit, cycle, "was applied on this link without its done");
          return;
        end
        if (parent == ROOT_INSTANCE) begin
          foreach (LINK_PARENT[l])
          if (LINK_PARENT[l] == ROOT_INSTANCE &&
              (fence.ack_arrived[l] < 0 || fence.ack_arrived[l] >= cycle))
            tb_log::error($sformatf(
                          "link %0d cycle %0d: done for %s before the root had the ack of instance %0d",
                          link,
                          cycle,
                          fence.name(),
                          LINK_CHILD[l]
                          ));
        end else begin
          int above = link_above(parent);
          if (fence.done_arrived[above] < 0 || fence.done_arrived[above] >= cycle)
            tb_log::error($sformatf(
                          "link %0d cycle %0d: done for %s forwarded before it reached instance %0d",
                          link,
                          cycle,
                          fence.name(),
                          parent
                          ));
        end
        if (fence.order <= last_done[link])
          tb_log::error($sformatf(
                        "link %0d cycle %0d: done for %s, ordered %0d, after the done of apply %0d",
                        link,
                        cycle,
                        fence.name(),
                        fence.order,
                        last_done[link]
                        ));
        else last_done[link] = fence.order;
        fence.done_cycle[link] = cycle;
      end

      default: ;
    endcase
  endfunction

  // The link monitor has checked that the flit is the oldest of its class on its way, so it
  // belongs to the oldest fence that sent one like it on this link and has not received it.
  function void arrival(int link, bit upward, sdn_flit_t received, longint cycle);
    if (received.msg == SDN_MSG_HOLD) begin
      hold_arrived[link][upward].push_back(cycle);
      return;
    end
    foreach (fences[f]) begin
      tb_bcast fence = fences[f];
      if (!same_tag(fence, received)) continue;
      case (received.msg)
        SDN_MSG_REQUEST:
        if (fence.request_cycle[link] >= 0 && fence.request_arrived[link] < 0) begin
          fence.request_arrived[link] = cycle;
          return;
        end
        SDN_MSG_APPLY:
        if (fence.apply_cycle[link] >= 0 && fence.apply_arrived[link] < 0) begin
          fence.apply_arrived[link] = cycle;
          return;
        end
        SDN_MSG_ACK:
        if (fence.ack_cycle[link] >= 0 && fence.ack_arrived[link] < 0) begin
          fence.ack_arrived[link] = cycle;
          return;
        end
        SDN_MSG_DONE:
        if (fence.done_cycle[link] >= 0 && fence.done_arrived[link] < 0) begin
          fence.done_arrived[link] = cycle;
          return;
        end
        default: ;
      endcase
    end
  endfunction

  // the origin answers once every node has acked, after the done reached it
  function void fence_answered(int node, tb_item item);
    tb_bcast fence = null;
    int above = link_above(node);
    longint cycle = item.valid_cycle;
    foreach (fences[f]) if (fences[f].item == item && !fences[f].answered) fence = fences[f];
    if (fence == null) begin
      tb_log::error($sformatf(
                    "instance %0d core %0d %s: broadcast fence answered in cycle %0d, never seen on the links",
                    node,
                    item.core,
                    item.name,
                    cycle
                    ));
      foreach (issued[node][i]) if (issued[node][i] == item) issued[node].delete(i);
      return;
    end
    fence.answered = 1'b1;
    fence.answer_cycle = cycle;
    answered_count++;
    foreach (LINK_CHILD[l])
    if (fence.apply_cycle[l] < 0 || fence.ack_arrived[l] < 0 || fence.ack_arrived[l] >= cycle)
      tb_log::error($sformatf(
                    "instance %0d: %s answered in cycle %0d before instance %0d acked it",
                    node,
                    fence.name(),
                    cycle,
                    LINK_CHILD[l]
                    ));
    if (above >= 0 && (fence.done_arrived[above] < 0 || fence.done_arrived[above] >= cycle))
      tb_log::error($sformatf(
                    "instance %0d: %s answered in cycle %0d before its done arrived",
                    node,
                    fence.name(),
                    cycle
                    ));
  endfunction

  function bit any_hold();
    foreach (hold_level[l]) if (hold_level[l][0] || hold_level[l][1]) return 1'b1;
    return 1'b0;
  endfunction

  function void final_check();
    foreach (issued[i])
    foreach (issued[i][f])
    tb_log::error($sformatf(
                  "instance %0d core %0d %s: broadcast fence never seen on the links",
                  i,
                  issued[i][f].core,
                  issued[i][f].name
                  ));
    foreach (fences[f]) begin
      if (!fences[f].answered)
        tb_log::error($sformatf("%s still outstanding at the end", fences[f].name()));
      else
        foreach (fences[f].done_cycle[l])
        if (fences[f].done_cycle[l] < 0)
          tb_log::error($sformatf(
                        "link %0d: no done for %s answered in cycle %0d",
                        l,
                        fences[f].name(),
                        fences[f].answer_cycle
                        ));
    end
    foreach (hold_level[l])
    if (hold_level[l][0] || hold_level[l][1])
      tb_log::error($sformatf("link %0d: hold still raised at the end", l));
    foreach (applies[l])
    if (acked[l] != applies[l].size())
      tb_log::error($sformatf(
                    "link %0d: %0d applies, %0d acks at the end", l, applies[l].size(), acked[l]));
  endfunction
endclass

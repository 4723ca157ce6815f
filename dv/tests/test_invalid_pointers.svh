  // descriptors that fail intake, each pointing into the buffers of two programs not yet fetched
  static task test_invalid_pointers();
    localparam int unsigned CH = 1;
    pnf_expect direct_program;
    pnf_expect list_program;
    pnf_expect malformed[$];
    pnf_expect e;
    pnf_desc_t direct_desc = make_desc(OPC_PROGRAM, CH, 2, 1, 203, 0, 9);
    pnf_desc_t list_desc = make_desc(OPC_PROGRAM, CH, 2, 1, 204, 0, 9, 1'b1);
    pnf_desc_t desc;
    pnf_ref_page direct_page = new();
    pnf_ref_page list_page = new();

    hold_reset();
    set_nand_times(1000, 1000, 3000);
    bring_up();
    direct_page.randomize_contents();
    list_page.randomize_contents();

    // the doorbell rings once, after the last descriptor
    submit(direct_desc, direct_program, direct_page, 0, 1'b0);
    submit(list_desc, list_program, list_page, 4, 1'b0);

    desc = make_desc(OPC_PROGRAM, CH, 2, 1, 205, 0, 9);
    desc.data_ptr = buffer_of(direct_program.desc.cid) + 16;
    submit(desc, e, null, 0, 1'b0);
    malformed.push_back(e);

    desc = make_desc(OPC_READ, CH, 2, 1, 203, 0, 9);
    desc.meta_ptr = buffer_of(direct_program.desc.cid) + META_OFFSET + 8;
    submit(desc, e, null, 0, 1'b0);
    malformed.push_back(e);

    desc = make_desc(OPC_READ, CH, 2, 1, 204, 0, 9);
    desc.flags[FLAG_SG] = 1'b1;
    desc.sg_count = 40;
    desc.data_ptr = buffer_of(list_program.desc.cid) + SG_LIST_OFFSET;
    submit(desc, e);
    malformed.push_back(e);

    foreach (malformed[i]) begin
      wait_done(malformed[i]);
      check(malformed[i].got_status == ST_INVALID,
            $sformatf("malformed descriptor %0d completed %s, expected INVALID", i, status_name(malformed[i].got_status)));
    end
    wait_done(direct_program);
    wait_done(list_program);
    check_raw_page(direct_desc, direct_page);
    check_raw_page(list_desc, list_page);

    // both pages read back as programmed
    desc = direct_desc;
    desc.opcode = OPC_READ;
    submit(desc, e);
    wait_done(e);
    desc = list_desc;
    desc.opcode = OPC_READ;
    submit(desc, e, null, 3);
    wait_done(e);
    wait_quiet(100_000);
    check_ring_idle();
  endtask

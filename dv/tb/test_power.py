# PME handshake and INTx wires across link falls

import cocotb

from model import tlp as T
from tb.harness import Harness

POSTED = ("ph", "pd")


def answer_turn_off(h):
    """Make every downstream link partner answer PME_Turn_Off with PME_TO_Ack, and count the answers."""
    answered = []
    for port in h.model.downstream_ports():
        controller = h.controllers[port]
        previous = controller.on_receive

        def receive(raw, cycle, port=port, previous=previous):
            header = T.parse(raw)
            if header.kind == "msg" and header.msg_code == T.MSG_PME_TURN_OFF:
                ack = T.message(T.MSG_PME_TO_ACK, T.ROUTE_GATHER, h.port_id(port), tag=0x5A)
                h.controllers[port].send(ack)
                answered.append((port, cycle))
            if previous:
                previous(raw, cycle)
        controller.on_receive = receive
    return answered


async def close_host_posted_credits(h):
    """Hold the host's posted credits and use up what the switch still holds, so none are left."""
    up = h.model.upstream
    host = h.controllers[up]
    host.set_hold(POSTED, True)
    left = (host.partner_limit["ph"][0] - host.partner_received["ph"][0]) % 256
    sender = h.downstream(0)
    before = host.received_tlps
    for i in range(left):
        h.write(sender, up, 0xF000 + 0x40 * i, 16, tag=0xF0 + i % 16)
    for _ in range(200):
        if host.received_tlps - before >= left:
            break
        await h.cycles(10)
    h.check(host.received_tlps - before >= left, "filler writes did not use up the host's posted credits")
    h.watchdog_paused = True
    h.log.info("host posted credits held at zero after %d filler writes", left)


def posted_to_host(h, port, count, tag):
    up = h.model.upstream
    for i in range(count):
        h.write(port, up, 0x10000 * port + 0x40 * i, h.rng.choice([16, 64, 128]), tag=(tag + i) % 256)


async def turn_off_round(h, answered, expected_ports, label):
    """Broadcast PME_Turn_Off from the host and wait until every expected port has answered."""
    up = h.model.upstream
    start = len(answered)
    h.controllers[up].send(T.message(T.MSG_PME_TURN_OFF, T.ROUTE_BCAST, 0, tag=0x11))
    for _ in range(400):
        if len(answered) - start >= len(expected_ports):
            break
        await h.cycles(10)
    ports = sorted(port for port, _ in answered[start:])
    h.check(ports == sorted(expected_ports), f"{label}: PME_TO_Ack answers from {ports}, expected {sorted(expected_ports)}")
    h.log.info("%s: PME_Turn_Off answered by ports %s", label, ports)


async def release_host(h):
    h.controllers[h.model.upstream].set_hold(POSTED, False)
    h.watchdog_paused = False
    await h.wait_idle()


@cocotb.test()
async def test_pme_to_ack_order(dut):
    """Writes and PM_PME held by zero host credits must reach the host before the one PME_TO_Ack (R2-4)."""
    h = Harness(dut)
    up = h.model.upstream
    h.controllers[up].throttle()
    await h.start()
    h.attach_agents()
    await h.configure()
    answered = answer_turn_off(h)
    await close_host_posted_credits(h)

    # Queue writes and a PM_PME on every downstream port behind the held credits
    ports = h.model.downstream_ports()
    for port in ports:
        posted_to_host(h, port, 6, 0x20)
        h.controllers[port].send(T.message(T.MSG_PM_PME, T.ROUTE_TO_RC, h.port_id(port), tag=0x31))
        posted_to_host(h, port, 2, 0x40)
    await h.cycles(200)
    await turn_off_round(h, answered, ports, "first round")
    await h.cycles(300)
    h.check(h.scoreboard.pme_acks == 0, "PME_TO_Ack reached the host while its posted credits were held")
    await release_host(h)
    h.check(h.scoreboard.pme_acks == 1, f"{h.scoreboard.pme_acks} PME_TO_Ack reached the host, expected 1")

    # A second round with open credits gathers again from the start
    for port in ports:
        posted_to_host(h, port, 3, 0x60)
    await turn_off_round(h, answered, ports, "second round")
    await h.wait_idle()
    h.check(h.scoreboard.pme_acks == 2, f"{h.scoreboard.pme_acks} PME_TO_Ack after two rounds, expected 2")
    h.log.info("PME_TO_Ack rounds: %d acks at the host, %d TLPs delivered", h.scoreboard.pme_acks,
               sum(h.scoreboard.delivered.values()))
    h.finish()


@cocotb.test()
async def test_pme_to_ack_link_down(dut):
    """A downstream port whose link is down is not waited for, and one PME_TO_Ack still follows the writes (R2-4)."""
    h = Harness(dut)
    up = h.model.upstream
    h.controllers[up].throttle()
    await h.start()
    h.attach_agents()
    await h.configure()
    answered = answer_turn_off(h)
    await close_host_posted_credits(h)

    # One port sends writes and then loses its link, the others send writes and a PM_PME
    ports = h.model.downstream_ports()
    down = ports[-1]
    posted_to_host(h, down, 4, 0x20)
    await h.cycles(100)
    h.controllers[down].drop_link()
    alive = [p for p in ports if p != down]
    for port in alive:
        posted_to_host(h, port, 5, 0x20)
        h.controllers[port].send(T.message(T.MSG_PM_PME, T.ROUTE_TO_RC, h.port_id(port), tag=0x31))
    await h.cycles(200)
    await turn_off_round(h, answered, alive, f"port {down} down")
    await h.cycles(300)
    h.check(h.scoreboard.pme_acks == 0, "PME_TO_Ack reached the host while its posted credits were held")
    await release_host(h)
    h.check(h.scoreboard.pme_acks == 1, f"{h.scoreboard.pme_acks} PME_TO_Ack reached the host, expected 1")
    h.log.info("PME_TO_Ack with port %d down: %d at the host", down, h.scoreboard.pme_acks)
    h.finish()


def root_wire(h, pin):
    return h.scoreboard.intx_root.get(pin, False)


async def wait_wire(h, pin, value, limit=2000):
    """Wait for the host's wire to take a value, because collapsed INTx messages have no expectation."""
    for _ in range(limit // 10):
        if root_wire(h, pin) == value:
            return True
        await h.cycles(10)
    return root_wire(h, pin) == value


@cocotb.test()
async def test_intx_link_down(dut):
    """INTA asserted at the host, then the port's link falls: the host must see the wire deasserted (R2-5)."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    port = h.downstream(0)
    pin = h.model.intx_upstream_pin(port, 0)
    h.controllers[port].send(T.intx(True, 0, h.port_id(port)))
    h.check(await wait_wire(h, pin, True), f"Assert_INTA of port {port} did not reach the host")
    h.log.info("port %d asserted INTA, host pin %d asserted; dropping the link", port, pin)
    h.controllers[port].drop_link()
    await h.wait_idle()
    h.check(await wait_wire(h, pin, False), f"host pin {pin} still asserted after the link of port {port} fell")
    h.finish()


@cocotb.test()
async def test_intx_link_down_assert_buffered(dut):
    """The Assert_INTA still waits in the ingress buffer when the link falls: the wire must end deasserted (R2-5)."""
    h = Harness(dut)
    up = h.model.upstream
    h.controllers[up].throttle()
    await h.start()
    h.attach_agents()
    await h.configure()
    await close_host_posted_credits(h)
    port = h.downstream(1)
    pin = h.model.intx_upstream_pin(port, 0)
    source = h.controllers[port]

    # Fill the path to the host until the port runs out of ingress credits and stays out
    for i in range(120):
        h.write(port, up, 0x100 * i, 256, tag=i)
    steady = 0
    for _ in range(300):
        await h.cycles(10)
        steady = steady + 1 if source.blocked is not None else 0
        if steady >= 20:
            break
    h.check(steady >= 20, f"port {port} never ran out of posted ingress credits")

    # The Assert needs a header credit only, so it enters behind writes that cannot move
    unsent = len(source.queue)
    source.queue.clear()
    source.send(T.intx(True, 0, h.port_id(port)))
    await h.cycles(50)
    h.check(source.idle, f"port {port} could not send its Assert_INTA")
    h.log.info("Assert_INTA of port %d in its ingress buffer behind %d writes (%d not sent); dropping the link",
               port, 120 - unsent, unsent)
    h.controllers[port].drop_link()
    await h.cycles(100)
    await release_host(h)
    await h.cycles(300)
    h.check(not root_wire(h, pin), f"host pin {pin} asserted at the end, port {port} link is down")
    h.finish()


@cocotb.test()
async def test_intx_link_down_shared_wire(dut):
    """Two ports hold one collapsed wire, one link falls: the host must still see it asserted (R2-5)."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()

    # Prefer two ports that share the wire with INTA, else give the second a pin that swizzles to it
    ports = h.model.downstream_ports()
    pairs = [(a, b) for a in ports for b in ports if a < b and (b - a) % 4 == 0]
    first, second = pairs[0] if pairs else (ports[0], ports[1])
    pin = h.model.intx_upstream_pin(first, 0)
    second_pin = (pin - second) % 4
    h.log.info("ports %d (pin 0) and %d (pin %d) share host pin %d", first, second, second_pin, pin)
    h.controllers[first].send(T.intx(True, 0, h.port_id(first)))
    h.controllers[second].send(T.intx(True, second_pin, h.port_id(second)))
    await h.wait_idle()
    h.check(await wait_wire(h, pin, True), f"host pin {pin} not asserted")
    h.controllers[first].drop_link()
    await h.cycles(500)
    await h.wait_idle()
    h.check(root_wire(h, pin), f"host pin {pin} deasserted while port {second} still asserts it")
    h.log.info("link of port %d down, host pin %d still asserted by port %d", first, pin, second)
    h.finish()


def answer_turn_off_except(h, silent):
    """Answer PME_Turn_Off from every downstream port but those in silent, which the test answers itself."""
    answered = []
    for port in h.model.downstream_ports():
        controller = h.controllers[port]

        def receive(raw, cycle, port=port):
            header = T.parse(raw)
            if header.kind == "msg" and header.msg_code == T.MSG_PME_TURN_OFF:
                answered.append((port, cycle))
                if port not in silent:
                    h.controllers[port].send(T.message(T.MSG_PME_TO_ACK, T.ROUTE_GATHER, h.port_id(port), tag=0x5A))
        controller.on_receive = receive
    return answered


async def wait_acks(h, count, limit=3000):
    for _ in range(limit // 10):
        if h.scoreboard.pme_acks >= count:
            break
        await h.cycles(10)
    return h.scoreboard.pme_acks


@cocotb.test()
async def test_pme_to_ack_link_down_after_answers(dut):
    """Every other port has answered, then the last port's link falls: the round ends with one PME_TO_Ack."""
    h = Harness(dut)
    up = h.model.upstream
    await h.start()
    h.attach_agents()
    await h.configure()
    ports = h.model.downstream_ports()
    last = ports[-1]
    answered = answer_turn_off_except(h, {last})

    # Writes to the host ahead of the answers, then the round
    for port in ports:
        posted_to_host(h, port, 4, 0x20)
    h.controllers[up].send(T.message(T.MSG_PME_TURN_OFF, T.ROUTE_BCAST, 0, tag=0x11))
    for _ in range(200):
        if len(answered) >= len(ports):
            break
        await h.cycles(10)
    await h.wait_idle()
    await h.cycles(300)
    h.check(h.scoreboard.pme_acks == 0,
            f"PME_TO_Ack reached the host before port {last} answered or went down")
    h.log.info("ports %s answered, port %d silent, %d PME_TO_Ack at the host; dropping its link",
               [p for p in ports if p != last], last, h.scoreboard.pme_acks)

    # The fall of the last awaited link ends the round
    h.controllers[last].drop_link()
    acks = await wait_acks(h, 1)
    await h.wait_idle()
    await h.cycles(200)
    h.check(h.scoreboard.pme_acks == 1, f"{h.scoreboard.pme_acks} PME_TO_Ack after the link of port {last} fell, expected 1")
    h.log.info("link of port %d down: %d PME_TO_Ack at the host", last, acks)

    # The next round leaves the port whose link is down out
    answered = answer_turn_off_except(h, set())
    await turn_off_round(h, answered, [p for p in ports if p != last], "second round")
    await wait_acks(h, 2)
    await h.wait_idle()
    h.check(h.scoreboard.pme_acks == 2, f"{h.scoreboard.pme_acks} PME_TO_Ack after two rounds, expected 2")
    h.finish()


@cocotb.test()
async def test_pme_to_ack_link_up_during_round(dut):
    """A link that comes up after PME_Turn_Off, before any answer, is not a member of the round, and its answer does not count."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    up = h.model.upstream
    ports = h.model.downstream_ports()
    late, slow = ports[-1], ports[0]
    h.controllers[late].drop_link()
    await h.cycles(200)
    received = answer_turn_off_except(h, set(ports))

    # PME_Turn_Off reaches every port but the late one, whose link then comes up before any answer
    h.controllers[up].send(T.message(T.MSG_PME_TURN_OFF, T.ROUTE_BCAST, 0, tag=0x11))
    for _ in range(200):
        if len(received) >= len(ports) - 1:
            break
        await h.cycles(10)
    h.check(sorted(p for p, _ in received) == sorted(set(ports) - {late}),
            f"PME_Turn_Off reached ports {sorted(p for p, _ in received)}, expected all but {late}")
    await h.start_links([late])
    await h.cycles(100)
    h.log.info("link of port %d up after PME_Turn_Off; members answer, port %d last", late, slow)

    # Every member but the slow one answers. The late port never received PME_Turn_Off, and an
    # answer from it is not counted
    for port in ports:
        if port != slow:
            h.controllers[port].send(T.message(T.MSG_PME_TO_ACK, T.ROUTE_GATHER, h.port_id(port), tag=0x5A))
    await h.wait_idle()
    await h.cycles(300)
    h.check(h.scoreboard.pme_acks == 0, f"PME_TO_Ack reached the host before port {slow}, a member, answered")

    # The last member answers and the round ends without the late port
    h.controllers[slow].send(T.message(T.MSG_PME_TO_ACK, T.ROUTE_GATHER, h.port_id(slow), tag=0x5A))
    acks = await wait_acks(h, 1)
    await h.wait_idle()
    await h.cycles(300)
    h.check(h.scoreboard.pme_acks == 1, f"{h.scoreboard.pme_acks} PME_TO_Ack at the host after every member answered, expected 1")
    h.log.info("round ended by port %d without port %d: %d PME_TO_Ack at the host", slow, late, acks)
    h.finish()


@cocotb.test()
async def test_pme_turn_off_joins_open_round(dut):
    """A second PME_Turn_Off joins the open round, which ends with one PME_TO_Ack, and later answers send nothing."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    up = h.model.upstream
    ports = h.model.downstream_ports()
    first = ports[0]
    received = answer_turn_off_except(h, set(ports))

    def answer(port):
        h.controllers[port].send(T.message(T.MSG_PME_TO_ACK, T.ROUTE_GATHER, h.port_id(port), tag=0x5A))

    # An answer with no round open is dropped
    answer(first)
    await h.wait_idle()
    await h.cycles(200)
    h.check(h.scoreboard.pme_acks == 0, "PME_TO_Ack reached the host for an answer with no round open")

    # The first port answers the first PME_Turn_Off, and a second one joins the round
    for turn in range(2):
        start = len(received)
        h.controllers[up].send(T.message(T.MSG_PME_TURN_OFF, T.ROUTE_BCAST, 0, tag=0x11 + turn))
        for _ in range(200):
            if len(received) - start >= len(ports):
                break
            await h.cycles(10)
        h.check(len(received) - start == len(ports), f"PME_Turn_Off {turn} reached {len(received) - start} ports")
        if turn == 0:
            answer(first)
            await h.wait_idle()
            await h.cycles(200)
    h.check(h.scoreboard.pme_acks == 0, f"PME_TO_Ack reached the host after port {first} alone answered")
    h.log.info("two PME_Turn_Off in one round, port %d answered before the second", first)

    # The others answer, and one PME_TO_Ack ends the round for both
    for port in ports[1:]:
        answer(port)
    acks = await wait_acks(h, 1)
    await h.wait_idle()
    await h.cycles(200)
    h.check(acks == 1, f"{acks} PME_TO_Ack after every member answered, expected 1")

    # Second answers after the round has ended are dropped
    for port in ports[:2]:
        answer(port)
    await h.wait_idle()
    await h.cycles(300)
    h.check(h.scoreboard.pme_acks == 1, f"{h.scoreboard.pme_acks} PME_TO_Ack after late second answers, expected 1")
    h.log.info("one PME_TO_Ack for two PME_Turn_Off, none for the answers before and after the round")
    h.finish()


@cocotb.test()
async def test_intx_upstream_link_flap(dut):
    """The upstream link falls and rises while INTA is asserted: the wire state is kept across the flap."""
    h = Harness(dut)
    await h.start()
    h.attach_agents()
    await h.configure()
    up = h.model.upstream
    ports = h.model.downstream_ports()
    pairs = [(a, b) for a in ports for b in ports if a < b and (b - a) % 4 == 0]
    first, second = pairs[0] if pairs else (ports[0], ports[1])
    pin = h.model.intx_upstream_pin(first, 0)
    second_pin = (pin - second) % 4
    h.controllers[first].send(T.intx(True, 0, h.port_id(first)))
    h.check(await wait_wire(h, pin, True), f"Assert_INTA of port {first} did not reach the host")
    sent = h.controllers[up].received_tlps

    # Flap the upstream link with the wire asserted
    h.log.info("port %d holds host pin %d; upstream link falls and rises", first, pin)
    h.controllers[up].drop_link()
    await h.cycles(300)
    await h.start_links([up])
    await h.cycles(200)

    # A second source on the same pin changes nothing, because the wire stayed asserted
    h.controllers[second].send(T.intx(True, second_pin, h.port_id(second)))
    await h.wait_idle()
    await h.cycles(200)
    h.check(h.controllers[up].received_tlps == sent,
            f"{h.controllers[up].received_tlps - sent} TLPs reached the host after the flap, expected none")

    # Both sources deassert, and only the last one is sent
    h.controllers[first].send(T.intx(False, 0, h.port_id(first)))
    await h.wait_idle()
    await h.cycles(200)
    h.check(root_wire(h, pin), f"host pin {pin} deasserted while port {second} still asserts it")
    h.controllers[second].send(T.intx(False, second_pin, h.port_id(second)))
    h.check(await wait_wire(h, pin, False), f"host pin {pin} not deasserted after both sources deasserted")
    h.log.info("after the flap: pin %d kept by port %d, deasserted once both ports released it", pin, second)

    # A new Assert is sent again
    h.controllers[first].send(T.intx(True, 0, h.port_id(first)))
    h.check(await wait_wire(h, pin, True), f"Assert_INTA of port {first} did not reach the host after the flap")
    h.finish()

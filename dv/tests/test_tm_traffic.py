"""Mixed traffic through the traffic manager, checked cell by cell and counter by counter."""

import cocotb

from tm_env import PORTS, PRIORITIES, MAX_LENGTH, TmEnv, pg


async def mixed_traffic(dut, seed: int, cells: int, max_length: int | None = None,
                        ready: float = 0.7, pause_probability: float = 0.001) -> None:
    env = TmEnv(dut, seed=seed)
    await env.start()
    if max_length is not None:
        await env.write(MAX_LENGTH, max_length)
    else:
        max_length = 9216
    await env.set_lossless([pg(0, 3), pg(0, 6), pg(1, 6), pg(1, 1)])

    env.egress_ready(ready)
    for ingress in env.ingress:
        ingress.gap = 0.05
        ingress.beat_gap = 0.02
    pulses = env.random_pause_in(probability=pause_probability, hold=(16, 300))
    for port in range(PORTS):
        env.send_random(port, cells, max_length=max_length)
    await env.wait_sent()

    pulses["run"] = False
    env.egress_ready(1.0)
    await env.finish()
    for port in range(PORTS):
        dut._log.info("ingress %d: %d cells, %d cycles with tready held, %d late starts",
                      port, env.ingress[port].sent_cells, env.hold_cycles(port),
                      env.ingress[port].late_starts)


@cocotb.test()
async def test_traffic_full_length(dut):
    """Cells of 1 byte to 9,216 bytes, every priority, both egress ports."""
    await mixed_traffic(dut, seed=101, cells=300)


@cocotb.test()
async def test_traffic_short_maximum(dut):
    """MAX_LENGTH of 700 bytes and cells up to exactly that length."""
    await mixed_traffic(dut, seed=102, cells=500, max_length=700, ready=0.6,
                        pause_probability=0.002)


@cocotb.test()
async def test_traffic_back_to_back(dut):
    """Short cells at full rate on both ports with tready high, so appends meet often."""
    env = TmEnv(dut, seed=103)
    await env.start()
    await env.set_lossless([pg(0, 7), pg(1, 7)])
    env.egress_ready(1.0)
    for port in range(PORTS):
        for _ in range(800):
            length = env.rng.choice([1, 64, 65, 128, 129, 200, 256])
            env.send(port, env.rng.randrange(PORTS), env.rng.randrange(PRIORITIES),
                     env.rng.randbytes(length))
    await env.wait_sent()
    await env.finish()

"""Floating-point reference of the rate-update rules."""

from dataclasses import dataclass

ONE_PACKET = 1 << 16
WINDOW_MAX = (1 << 24) - 1
PACE_MAX = (1 << 24) - 1
RTT_MAX = (1 << 20) - 1
EXCESS_MAX = 65_535
ACKED_MAX = 255

ACK = 0
NACK = 1
RETRANSMIT = 2


@dataclass
class State:
    fabric_cwnd: int
    endpoint_cwnd: int
    last_decrease: int
    rtt: int
    fabric_target: int
    endpoint_target: int


@dataclass
class Params:
    cwnd_min: int = 1_024
    cwnd_max: int = 8_388_608
    additive_increase: int = 4_096
    max_decrease: int = 32_768
    fabric_gain: int = 671
    endpoint_gain: int = 1_342
    once_per_rtt: int = 1


@dataclass
class Event:
    kind: int
    acked: int
    t1: int
    rx_time: int
    residence: int
    state: State


@dataclass
class Result:
    state: State
    cwnd: int
    pace: int
    paced: int


def signed32(value):
    value %= 1 << 32
    return value - (1 << 32) if value >= 1 << 31 else value


def round_half_up(value):
    return int(value + 0.5) if value >= 0 else -int(-value + 0.5)


def trunc16(value):
    """Keep the 16 most significant bits."""
    drop = max(value.bit_length() - 16, 0)
    return (value >> drop) << drop


def clamp(value, params):
    return min(max(value, params.cwnd_min), params.cwnd_max)


def fraction(delay, target, gain, params):
    excess = min(delay - target, EXCESS_MAX)
    return min(gain * excess // 256, params.max_decrease)


def update(params, event):
    """Apply one event to a connection's state."""
    state = event.state
    fabric_delay = max(signed32(event.rx_time - event.t1 - event.residence), 0)
    endpoint_delay = event.residence
    sample = min(max(signed32(event.rx_time - event.t1), 0), RTT_MAX)
    fabric_target = 8 * state.fabric_target
    endpoint_target = 8 * state.endpoint_target

    permitted = (not params.once_per_rtt or
                 (event.rx_time - state.last_decrease) % (1 << 32) >= state.rtt)

    # Increase shared by both windows
    previous = clamp(min(state.fabric_cwnd, state.endpoint_cwnd), params)
    step = params.additive_increase * min(event.acked, ACKED_MAX)
    if previous < ONE_PACKET:
        increase = 16 * step
    else:
        increase = min(round_half_up(step * 2.0**20 / trunc16(previous)), WINDOW_MAX)

    windows = []
    decreased = False
    for window, delay, target, gain in (
            (state.fabric_cwnd, fabric_delay, fabric_target, params.fabric_gain),
            (state.endpoint_cwnd, endpoint_delay, endpoint_target, params.endpoint_gain)):
        below = delay < target
        if event.kind == RETRANSMIT:
            action = "decrease" if permitted else "hold"
            cut = params.max_decrease
        elif below:
            action = "increase" if event.kind == ACK else "hold"
            cut = 0
        else:
            action = "decrease" if permitted else "hold"
            cut = fraction(delay, target, gain, params)
        if action == "increase":
            window = window + increase
        elif action == "decrease":
            window = window - window * cut // ONE_PACKET
            decreased = True
        windows.append(clamp(window, params))

    if event.kind == RETRANSMIT:
        rtt = state.rtt
    elif state.rtt == 0:
        rtt = sample
    else:
        rtt = state.rtt + (sample - state.rtt) // 8

    cwnd = min(windows)
    paced = int(cwnd < ONE_PACKET)
    if not paced or rtt == 0:
        pace = 0
    elif cwnd == 0:
        pace = PACE_MAX
    else:
        pace = min(round_half_up(rtt * 2.0**16 / cwnd), PACE_MAX)

    new_state = State(
        fabric_cwnd=windows[0],
        endpoint_cwnd=windows[1],
        last_decrease=event.rx_time if decreased else state.last_decrease,
        rtt=rtt,
        fabric_target=state.fabric_target,
        endpoint_target=state.endpoint_target,
    )
    return Result(state=new_state, cwnd=cwnd, pace=pace, paced=paced)

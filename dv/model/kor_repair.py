"""Map requests of a repaired direction and the count of rejected flits at its receiver."""

from dataclasses import dataclass

from kor_flit import MSG_MAP_REQ, Sideband

FLIT_MOD = 1 << 16
REQUEST_IDS = 16

# Flits past the switch flit that an unanswered request keeps the count held
HOLD_FLITS = 64

# A's TX map is ready only 7 cycles after A takes a request, so a switch flit must be at
# least this many flits past F to be met
SWITCH_AHEAD = 2


def switch_flit(completed: int, lead: int) -> int:
    """Switch flit N picked when the RX has completed this many flits."""
    return completed + (lead or 1)


def in_time(switch: int, next_flit: int) -> bool:
    return SWITCH_AHEAD <= (switch - next_flit) % FLIT_MOD < FLIT_MOD // 2


def late_switch(next_flit: int, half: bool) -> int:
    """Flit at which A applies a late request of its own width, taken when its next
    hand-off is flit ``next_flit``."""
    return next_flit + (1 if half else 2)


@dataclass
class MapRequest:
    req_id: int
    mask: int
    half: bool
    switch: int

    def sideband(self) -> Sideband:
        return Sideband(msg_type=MSG_MAP_REQ, req_id=self.req_id, mask=self.mask,
                        half=int(self.half), switch_flit=self.switch % FLIT_MOD)


class MapRequester:
    """B: the request it repeats in its headers and the hold on its rejected-flit count.
    ``completed`` is the number of flits B's RX has completed, so flit ``completed`` is the
    one arriving."""

    def __init__(self, retrain_limit: int, first_id: int = 0):
        self.retrain_limit = retrain_limit or 1
        self.next_id = first_id % REQUEST_IDS
        self.request: MapRequest | None = None
        self.acked = False
        self.rejected = 0

    def decide(self, mask: int, half: bool, completed: int, lead: int) -> MapRequest:
        self.request = MapRequest(self.next_id, mask, half, switch_flit(completed, lead))
        self.next_id = (self.next_id + 1) % REQUEST_IDS
        self.acked = False
        self.rejected = 0
        return self.request

    def sideband(self) -> Sideband | None:
        """MAP_REQ for the next B to A header, sent until acknowledged or trained."""
        if self.request is None or self.acked:
            return None
        return self.request.sideband()

    def take_record(self, map_ack_valid: int, map_ack_id: int) -> None:
        if self.request is not None and map_ack_valid and map_ack_id == self.request.req_id:
            self.acked = True

    def held(self, flit: int) -> bool:
        """Whether the verdict of this flit leaves the count at zero. Flit N itself is held,
        and so is flit N + 64 while the request is unanswered."""
        if self.request is None:
            return False
        passed = flit > self.request.switch
        bound = flit > self.request.switch + HOLD_FLITS
        return not (passed and (self.acked or bound))

    def verdict(self, accepted: bool, flit: int) -> bool:
        """Count the verdict of one flit and return True when it starts a warm retrain."""
        if accepted or self.held(flit):
            self.rejected = 0
            return False
        self.rejected += 1
        return self.rejected >= self.retrain_limit

    def train(self) -> None:
        self.request = None
        self.acked = False
        self.rejected = 0


class MapTaker:
    """A: which requests it takes and where it applies them."""

    def __init__(self, half: bool = False):
        self.half = half
        self.last_id: int | None = None

    def take(self, message: Sideband, next_flit: int) -> str | None:
        """Outcome of a sideband read from an accepted flit when A's next hand-off is flit
        ``next_flit``: None (not taken), "switch" (at N), "late" (at ``late_switch``) or
        "retrain"."""
        if message.msg_type != MSG_MAP_REQ or message.req_id == self.last_id:
            return None
        self.last_id = message.req_id
        if in_time(message.switch_flit, next_flit):
            return "switch"
        if bool(message.half) != self.half:
            return "retrain"
        return "late"

    @property
    def ack_id(self) -> int | None:
        return self.last_id

    def train(self) -> None:
        self.last_id = None


def dead_lane_repair(lead: int, retrain_limit: int, delay_ab: int, delay_ba: int,
                     lost_until_switch: bool, lost_for_good: bool, flits: int = 2000) -> dict:
    """Same-width repair of a lane of A to B that is dead from flit 0, in whole flits.

    A hands off flit ``t`` at step ``t`` and B completes it at step ``t + delay_ab``; a
    B to A header sent at step ``t`` reaches A at ``t + delay_ba``. B's threshold event
    comes with its first rejected flit. MAP_REQs are wiped from B's headers while B's RX
    has not completed flit N, or always. Returns the flits at which things happened.
    """
    requester = MapRequester(retrain_limit)
    taker = MapTaker()
    result = {"switch": None, "a_applies": None, "first_good": None, "retrain": None,
              "acked": None, "wiped": 0, "sent_after_switch": 0}
    in_flight_ba = {}
    a_switch = None
    ack_from = None
    for step in range(flits):
        # B's RX completes flit k; it is good when both maps agree and avoid the dead lane
        k = step - delay_ab
        if k >= 0:
            a_new = a_switch is not None and k >= a_switch
            b_new = requester.request is not None and k >= requester.request.switch
            accepted = a_new and b_new
            if ack_from is not None and k >= ack_from:
                requester.take_record(1, taker.ack_id)
                if result["acked"] is None and requester.acked:
                    result["acked"] = k
            if requester.request is None:
                requester.decide(1 << 5, False, k + 1, lead)
                result["switch"] = requester.request.switch
            elif requester.verdict(accepted, k):
                result["retrain"] = k
                break
            if accepted and result["first_good"] is None:
                result["first_good"] = k

        # B's header of this step, wiped in flight or not
        message = requester.sideband()
        if message is not None:
            completed = max(k + 1, 0)
            switch = requester.request.switch
            if completed > switch:
                result["sent_after_switch"] += 1
            if lost_for_good or (lost_until_switch and completed <= switch):
                result["wiped"] += 1
            else:
                in_flight_ba[step + delay_ba] = message

        # A takes what arrives before its next hand-off, flit step + 1
        message = in_flight_ba.pop(step, None)
        if message is not None and a_switch is None:
            outcome = taker.take(message, step + 1)
            if outcome == "switch":
                a_switch = requester.request.switch
            elif outcome == "late":
                a_switch = late_switch(step + 1, taker.half)
            if outcome is not None:
                ack_from = step + 1
                result["a_applies"] = a_switch
    return result
